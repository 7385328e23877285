# Squaresail-ERU

Squaresail-ERU is the reset and error-recovery engine of an NVMe controller.
It keeps one record for every command in flight (up to 1,024 across 64 I/O
queue pairs and the admin queue), sits in line on the descriptor, done and
completion streams so that it can cancel any command, fence any queue and drop
stale traffic, and watches the AXI port of every engine through passive taps.
It tears down one queue while the others run, cancels single commands, and
quiesces and resets the fetch, data, CQ post and MSI-X engines in a fixed
order without cutting an AXI transaction. It moves no data itself.

This is release 1.1, with the points still open listed under the known
issues. The ports, registers and rules are specified in
[doc/interface.rst](doc/interface.rst), the faults found when the architecture
was reviewed in [doc/design_review.rst](doc/design_review.rst), the test plan
in [doc/verification.rst](doc/verification.rst), and the firmware's register
map in [sw/sqs_eru_regs.h](sw/sqs_eru_regs.h).

The repository also holds its companion, the SR-IOV queue manager `sqs_vqm`
(see [below](#sr-iov-queue-manager)), which presents one PF and up to 63 VFs
over one Squaresail-ERU. It is specified in
[doc/vqm_interface.rst](doc/vqm_interface.rst), with its register map in
[sw/sqs_vqm_regs.h](sw/sqs_vqm_regs.h).

## Block diagram

```
               host register writes, FLR           APB4 (firmware)
                         |                               |
                   +-----v-----+   fatal   +---------+  +v--------+
                   |  sqs_rst  |<----------| sqs_evt |<-| sqs_csr |
                   | CC, CSTS  |           | events, |  | regs,   |
                   +--+-----+--+           | log     |  | FIFOs   |
          silent,clear|     |quiesce all   +-^---+---+  +-+----^--+
                      |     |                |   |abort   |cmd |done
  fetch  insert  +----v-----|----------------|---v--+  +--v----+--+
  ------------->|       sqs_tag                     |<-| sqs_tdn  |
  <--- tag, gen |  in-flight table: insert lane,    |  | 4 slots  |
  descriptors ->|  main lane, walks, free tags,     |  +-+----+---+
  done reports->|  completion and release output    |    |    |reset engine
  completions ->|                                   |    |  +-v--------+
  <- to engines +-----^-----------------------------+    |  | sqs_dmq  |-> quiesce,
  <- cancels          | state, epochs                    |  | ordered  |   engine reset
  <- CQ post          +--------------+-------------------+  | reset    |<- AXI taps
                                     |  sqs_qctx            +----------+
  <- queue control, fences ----------+  SQ/CQ contexts, epochs
```

## Features

- In-flight table with two lanes in a two-stage pipeline: one insert and one
  other operation (descriptor, done report, completion request, abort, walk
  step) per cycle, with forwarding of every stage-2 write to a stage-1 read.
- Record, next and prev arrays on fakeregfile_128x64 macros through a 2W1R
  wrapper with a live-value table; per-queue doubly linked lists.
- 4-bit epochs per queue and generations per tag; stale requests are dropped
  and counted.
- Delete I/O SQ, Abort by SQID and CID, Create and Delete of SQs and CQs, and
  RESET_ENGINE through an 8-entry firmware command FIFO with four teardown
  slots. Teardown waits on busy flags of the in-flight table and the queue
  contexts, never on fixed cycle counts.
- Controller reset by CC.EN, NSSR and FLR, normal and abrupt shutdown, and
  controller-fatal events, with every engine quiesced and reset in the order
  fetch, read engines, write engines, CQ post, MSI-X. A controller reset takes
  over a single-engine reset in any of its phases without breaking the order,
  and a timeout on every wait of the sequence lets CSTS.RDY fall even when an
  engine never answers.
- Event capture from the AXI taps, parity flags and watchdogs, a firmware
  severity table, and a 64-entry timestamped log.

## SR-IOV queue manager

`sqs_vqm` makes the controller appear as one physical function and NUM_VF
virtual functions (15 by default, 1 to 63), each with its own controller
registers, admin queue and I/O queues, while the queues, the in-flight table
and the engines of Squaresail-ERU stay shared. It owns every doorbell,
translates function queue numbers to physical queues, schedules fetch fairly
across functions, keeps one function from using the slots and CQ space of
another, and resets one VF while the others run. It moves no data.

```
 host writes (every function)          APB4 (firmware)
        |                                    |
  +-----v------+  PF registers   +-----------v-----------+
  | sqs_vqm_   |---------------->| sqs_vqm_csr           |
  | host       |  to sqs_eru     | registers, error FIFO |
  | VF regs,   |                 +--+--------+--------+--+
  | doorbells  |                    |        |        |
  +--+-----+---+   +-------------+  |  +-----v-----+  |
     |tails|heads  | sqs_vqm_map |<-+  | sqs_vqm_  |<-+ firmware queue commands
     |     |       | functions,  |     | cmd       |----> hardware commands of sqs_eru
  +--v-----+---+   | ranges,     |     | checks,   |<---- done entries
  | sqs_vqm_   |   | owners      |     | tickets,  |
  | sched      |   +-------------+     | queues    |
  | DRR grants,|                       +-----^-----+
  | slots,     |--> fetch grants             | deletes, creates
  | credits    |<-- fetch returns      +-----+-----+
  +-----^------+                       | sqs_vqm_fn|<-- VF FLR, CC of each VF,
        | releases                     | VF states,|    events of sqs_eru
  +-----+------+                       | function  |--> VF CSTS, FLR acknowledge,
  | sqs_vqm_   |<-- completions of     | reset     |    admin contexts
  | cpl        |    sqs_eru            +-----------+
  |            |--> CQ post engine, drops reported to sqs_eru
  +------------+
```

- Function table with a contiguous range of physical queues per function,
  checked on every write (no overlap, only while the function is quiet), and
  the owner of every physical queue for the reverse translation.
- Doorbells of every function at one write per cycle, with Invalid Doorbell
  Register and Invalid Doorbell Write Value records in an 8-entry error FIFO,
  and CQ heads never past the posted tail.
- One fetch grant per cycle of 1 to 8 entries: deficit round robin over
  functions with weights 1 to 255, admin SQ first inside a function, and every
  grant within the owner's slots (a reserved minimum, a shared pool and a cap)
  and the bound CQ's credits.
- VF controller states for enable, disable, normal and abrupt shutdown, FLR,
  offline and fatal events, with a function-reset engine that deletes a VF's
  queues through the hardware command port while the other functions run,
  and drops the VF's completions from the first cycle of its reset.
- Containment: a CQ post or MSI-X error of a VF makes that VF fatal instead of
  the whole controller.

The block is tested at the system level with the real Squaresail-ERU and its
reference model (`dv/vqm`, [dv/vqm/README.rst](dv/vqm/README.rst)), and every
unit has a unit test with a reference model of its own. Its tests also run in
Verilator under `make coverage`. Formal proofs and layout of the block are not
yet done.

## Use

```
make lint      # Verilator -Wall and slang on every shipped build
make test      # every test of dv/tests.list; SEED, NUM_TAGS, NUM_IOQ, NUM_DMA
make elab      # no latch, loop, undriven or multiply driven net
make formal    # proofs at 4 tags, 2 queues and 1 engine per direction
make coverage  # line, branch and cover-point coverage in Verilator
make mutants   # the deliberate one-line faults of dv/mutants/mutants.tsv
make targets   # only the tests that measure the figures of dv/targets.list
make synth     # ASAP7 synthesis at 1.875 ns; sqs_vqm with SYNTH_TOP=sqs_vqm
               # SYNTH_F=rtl/sqs_vqm.f SYNTH_SDC=syn/sqs_vqm.sdc and NUM_VF
make gls       # gate-level runs of the netlist of make synth
make pnr       # layout, timing and equivalence of each unit (syn/README.rst)
```

`make test SEED=7 NUM_TAGS=64` repeats a random run exactly, and `make test
TEST=name` runs one test. The tools that run each step, and their versions, are
listed in [tools/README.rst](tools/README.rst). CI runs `.ci/run`, which runs
`make coverage test mutants lint elab` at once under one make jobserver sized
to the cores, with `make formal` beside them on two slots. Synthesis, the
gate-level runs and layout run outside CI.

## Tests

`dv/tests.list` holds every test that `make test` and CI run: unit tests of
the shared pieces (`dv/unit`), the in-flight table's own testbench with its
reference model (`dv/tag`, [dv/tag/README.rst](dv/tag/README.rst)), and the
top-level testbench with neighbor models, a transaction-level reference model,
the invariant checkers and a reset-order checker (`dv/tb`, `dv/model`,
`dv/tests`, [dv/tb/README.rst](dv/tb/README.rst)). The properties of the proofs
and the cover points of the test plan are bound into every top-level test.
Most tests run at the default sizes (1,024 tags, 64 I/O queues, 4 engines per
direction). The size extremes run in CI too: 64 tags in most of the table's
tests and several top-level ones, 4,096 tags with 128 queues and 8 engines per
direction in a random and a queue test at the top and in the table's random
test, and 64 tags with 1 queue and 1 engine per direction in random, reset and
engine-reset tests. Lint and elaboration cover six size sets of
Squaresail-ERU and the three shipped sizes of `sqs_vqm` (1024/64/15, 64/1/1
and 4096/128/63 as tags/queues/VFs). The tests of `sqs_vqm` are the unit tests
of its seven units (`dv/unit`), most at 1, 15 and 63 VFs, and the system tests
`vqm_*` with the real Squaresail-ERU, its neighbor models, its reference model
and a reference model of the queue manager (`dv/vqm`), at 15 VFs and, in a
random and a smoke test, at 1 and 63 VFs. Every test also runs in Verilator
under `make coverage`, with the same seeds and checks.

The tests that measure the targets of the requirements are in the list too.
A test prints each figure it measures as a line `FIGURE name value unit`, and
`make test` ends with a table of every figure printed in the run, with the test
that measured it. A test named in `dv/targets.list` fails when it leaves out a
figure listed there or when the figure misses the bound given there, which is
the one the requirements or the specification state.

## Results

Targets of the requirements and the specification, measured by `make test`
(seed 1, 1,024 tags, 64 I/O queues, 4 engines per direction). The top-level
target tests run with the host memory model at 0.92 beats per cycle per
direction, 400 cycles of read latency, 16-beat bursts and a CQ post engine
that takes one completion per cycle.

| target | test | requirement | measured |
| --- | --- | --- | --- |
| CSTS.RDY falls after CC.EN falls, 1,024 commands and 32 bursts per engine in flight | `eru_target_reset` | 3,000 cycles | 2,232 cycles |
| Delete I/O SQ with 256 live tags, from the later of fence acknowledge and last burst end, bursts in flight | `eru_target_delete` | 600 cycles | 8 cycles |
| the same with no bursts in flight | `eru_target_delete` | 600 cycles | 397 cycles |
| completions of 56 queues while 8 are deleted and recreated, against a baseline, 200,000 cycles | `eru_target_isolation` | within 3% | 0.0% |
| CSTS.CFS and `o_gfence` after a fatal SLVERR or DECERR on a tap, worst case of each kind of engine | `eru_fatal_fence` | 8 cycles | 3 cycles for every kind |
| inserts and unlinks of the in-flight table, one queue, 3,000 cycles after a warm-up of 64 | `tag_throughput`, `tag_throughput_1024` | 1 each per cycle | 1.000 each per cycle, both in every cycle |

The isolation test offers 85% of the link in each direction, so its completion
count is set by the traffic offered. The command latency of its 56 untouched
queues, from the insert handshake to the completion taken on `o_cqe`, is
measured in both runs:

| run | mean | 99th percentile |
| --- | --- | --- |
| baseline | 297.1 cycles | 954 cycles |
| 8 queues deleted and recreated | 284.2 cycles | 788 cycles |

Targets of the SR-IOV queue manager, measured by `make test` (seed 1, 1,024
tags, 64 I/O queues, 15 VFs) with the real Squaresail-ERU and the same host
memory model. The conditions of each test are in
[dv/vqm/README.rst](dv/vqm/README.rst).

| target | test | requirement | measured |
| --- | --- | --- | --- |
| doorbell writes taken, sustained | `vqm_target_doorbell` | 1 per cycle | 1.00 per cycle |
| completion shares against weight shares, every function backlogged, equal weights | `vqm_target_shares` | within 5% | 0.26% |
| the same with weights 1, 2, 4 and 8 repeated | `vqm_target_shares` | within 5% | 0.29% |
| VF FLR acknowledge after the last burst of its commands ends, 8 I/O queue pairs, 256 commands in flight | `vqm_target_flr` | 1,000 cycles | 94 cycles |
| completions of the PF and 10 VFs while 4 VFs are reset by FLR and a fifth stops reading its CQ, against a baseline | `vqm_target_isolation` | within 3% | 1.89% |
| 99th-percentile command latency of the same functions, against the baseline | `vqm_target_isolation` | within 10% | 8.46% lower |
| fetch grants per cycle, every SQ backlogged, and with sparse doorbells | `vqm_sched` | 1 per cycle | 1.000 per cycle in both |

Synthesis on ASAP7 (slow corner, 1.875 ns), measured by `make synth` at each
shipped size on the RTL of this release. The
slack is the estimate after layout repair; synthesis trades spare time for
area, so a met clock shows a small slack. Cells, registers and area by unit are in
[syn/README.rst](syn/README.rst).

The SR-IOV queue manager `sqs_vqm` is synthesized alone with its own
constraints (`make synth SYNTH_TOP=sqs_vqm SYNTH_F=rtl/sqs_vqm.f
SYNTH_SDC=syn/sqs_vqm.sdc` and the sizes below). It meets 1.875 ns at every
shipped size by that estimate, and its netlist as written misses (see the
known issues).

| sizes (tags/queues/VFs) | size arguments | slack | area | cells | registers |
| --- | --- | --- | --- | --- | --- |
| 1024/64/15 | `NUM_TAGS=1024 NUM_IOQ=64 NUM_VF=15` | 10 ps | 16,840.9 um2 | 148,079 | 21,661 |
| 64/1/1 | `NUM_TAGS=64 NUM_IOQ=1 NUM_VF=1` | 1 ps | 2,165.4 um2 | 16,854 | 3,748 |
| 4096/128/63 | `NUM_TAGS=4096 NUM_IOQ=128 NUM_VF=63` | 1 ps | 46,349.5 um2 | 420,064 | 54,701 |

| sizes (tags/queues/engines) | make command | slack | area | cells | registers | macros |
| --- | --- | --- | --- | --- | --- | --- |
| 1024/64/4 | `make synth` | 5 ps | 25,544.8 um2 | 149,328 | 31,975 | 22 |
| 64/1/1 | `make synth NUM_TAGS=64 NUM_IOQ=1 NUM_DMA=1` | 4 ps | 8,101.5 um2 | 55,932 | 16,284 | 0 |
| 4096/128/8 | `make synth NUM_TAGS=4096 NUM_IOQ=128 NUM_DMA=8` | 13 ps | 77,230.1 um2 | 314,642 | 60,720 | 137 |
| 64/128/8 | `make synth NUM_TAGS=64 NUM_IOQ=128 NUM_DMA=8` | 6 ps | 28,446.4 um2 | 215,091 | 46,240 | 1 |
| 4096/1/1 | `make synth NUM_TAGS=4096 NUM_IOQ=1 NUM_DMA=1` | 8 ps | 38,686.6 um2 | 115,006 | 24,704 | 88 |

`make gls` runs the netlist of `make synth` at 1024/64/4 in the simulator with
the platform's cell models: on the netlist of this release the top-level test
`traffic` passes with its scoreboard (2,017 completions), and a start from
unknown register values leaves reset with every control output known. At
4096/128/8 both passed on the netlist of an earlier revision of this release
and were not rerun.

Layout (`make pnr`) runs unit by unit under OpenROAD-flow-scripts on ASAP7,
because the whole block is far past the 40,000 cells that a layout run takes
here. `sqs_tag` runs at 1024/16/4 (all 1,024 entries and its 22 macros, a
quarter of the queues) and `sqs_dmq` at 1024/64/3, because each is past
40,000 cells alone at the default sizes; the other five units run at the
default sizes. Every unit routes with no DRC violation and no negative setup
or hold slack at the slow and fast corners at 1.875 ns, and every routed
netlist is proved equal to its RTL, on the RTL of this release (`make pnr`).
The 22 macros of `sqs_tag` are placed in
columns by a script of the layout settings, with their pin edges clear of
other macros and of the power straps, because the placer's own floorplans
left hundreds of router violations at those edges. A single macro with a
register on every pin (`make pnr-sqs_ram_tile`) is placed by a script of its
own on the same track grid and routes clean. The figures of each unit and the
floorplans of the table and the tile are in [syn/README.rst](syn/README.rst).

| unit | size | cells | WC setup / hold | BC setup / hold | DRC | equivalence |
| --- | --- | --- | --- | --- | --- | --- |
| sqs_rst | 1024/64/4 | 1,549 | 814.1 / 13.3 ps | 893.7 / 27.8 ps | 0 | proved |
| sqs_csr | 1024/64/4 | 5,583 | 474.7 / 22.0 ps | 756.7 / 32.2 ps | 0 | proved |
| sqs_tdn | 1024/64/4 | 7,272 | 698.6 / 17.5 ps | 824.2 / 29.6 ps | 0 | proved |
| sqs_qctx | 1024/64/4 | 11,517 | 656.8 / 42.4 ps | 783.4 / 22.7 ps | 0 | proved |
| sqs_evt | 1024/64/4 | 35,510 | 355.7 / 41.4 ps | 622.9 / 17.5 ps | 0 | proved |
| sqs_dmq | 1024/64/3 | 38,727 | 735.6 / 22.6 ps | 820.9 / 9.3 ps | 0 | proved |
| sqs_tag | 1024/16/4 | 56,325 | 217.2 / 36.3 ps | 521.2 / 13.2 ps | 0 | proved |

`make formal` proves at 4 tags, 2 queues and 1 engine per direction that the
in-flight table keeps its per-queue lists consistent, ends every command
exactly once, never frees a tag with bursts in flight and walks each list
without skipping or repeating a tag; that engines are reset strictly in stage
order (a stage passed by a sequence timeout counting as done only after its
timeout event), never with a burst on their tap, also when a controller reset
takes over a single-engine reset; that every firmware command gets exactly one
done entry, at the latest 12 cycles into a controller reset, and no slot runs
two walks; and that the firmware FIFOs lose, duplicate and reorder nothing.
Every proof is unbounded ([formal/README.rst](formal/README.rst)). The
properties also run as assertions in the simulator.

`make coverage` measures the RTL of both blocks in Verilator over every test
of the list ([doc/coverage.rst](doc/coverage.rst)) and requires 90% of the
line and branch points of every unit and of the whole RTL, with 6 exclusions,
each with its reason. A whole run in the `.ci/run` of this release measured
98.0% of the line points (940 of 959) and 99.1% of the branch points (1,254
of 1,266) as Verilator counts them, with every one of the 322 cover bins that
are not excluded hit. Squaresail-ERU reached 100% in every unit but `sqs_tdn`
(97.9% of lines), and the lowest units of `sqs_vqm` were `sqs_vqm_fn` (91.2%
of lines, 103 of 113, and 95.2% of branches) and `sqs_vqm_map` (94.4% of
lines). In that run three forms of
`vqm_host` and `vqm_map` failed as marked, and every other test passed. The
coverage run prints the target figures without their bounds, and in
Verilator `vqm_target_isolation` measured its 99th-percentile latency 10.55%
lower than the baseline, outside the 10% that `make test` holds it to in the
project simulator.

`make mutants` applies each row of `dv/mutants/mutants.tsv`, deliberate
one-line faults, to a copy of the tree
([dv/mutants/README.rst](dv/mutants/README.rst)). Of the 30 rows of
Squaresail-ERU, 24 are caught by their tests, 5 are proved equivalent to the
design with eqy and 1 is waived with its reason. Of the 30 rows of `sqs_vqm`,
26 are caught by the unit tests of its units, 3 are proved equivalent and 1 is
waived with its reason. All 60 rows ran in that `.ci/run`: 58 passed
and the 2 waived rows were skipped.

`.ci/run` runs every target at once under one jobserver. A whole run of this
release on a clean clone took 2,104 seconds for coverage, test, mutants, lint
and elab on 8 cores, with the proofs beside them. `make test` passed all 260
tests, and the proofs passed. The
times of each target alone, measured earlier at `JOBS=4` on the shared
machine:

| make command | time | CPU time | load average |
| --- | --- | --- | --- |
| `make lint JOBS=4` | 102 s | 54 s | 23 |
| `make elab JOBS=4` | 5 s | 3 s | 16 |
| `make formal JOBS=4` | 555 s | 379 s | 41 |
| `make test JOBS=4` | 1,181 s | 2,203 s | 59 |
| `make coverage JOBS=4` | 4,736 s | 9,009 s | 42 |
| `make mutants JOBS=4` | 1,160 s | 821 s | 41 |

Those times are of the test list before the tests of `sqs_vqm` joined it. Not
run for this release: a layout of the whole block in one piece, layouts of
`sqs_tag` and `sqs_dmq` at their default sizes, DRC and LVS beyond the
router's own checks (the PDK has no sign-off deck for ASAP7), gate-level runs
of the routed netlists, and a gate-level run at 4096/128/8 on the RTL of this
release.

## Known issues

- The fatal fence latency is measured with one error at a time, at the default
  sizes only, and the table's insert and unlink rate on one queue with every
  output ready.
- While the cancel, release or completion outputs are busy, the cycle in
  which a done or descriptor port held for a pending abort is ready again
  depends on room in those outputs, which is not seen at the ports. The
  specification gives its earliest cycle, exact when the outputs are idle, and
  a latest bound. The reference model checks the bound after error reports
  only, not after PROTO_DONE or PROTO_BIND aborts.
- The specification does not say what happens when two ports offer PROTO_DONE
  or PROTO_BIND requests for different tags in the same cycle, nor whether a
  done report raises PROTO_DONE when a burst of its tag starts or ends on the
  tap in the same edge, nor whether a descriptor for a tag whose records are
  bound to several engines raises PROTO_BIND. The reference model accepts a
  controller-fatal event in those cases.
- One point of `sqs_tdn` (a queue fault whose pending bit was cleared before
  its decision) is taken as unreachable by reading the RTL, with no proof.
  The points not reached are listed in [doc/coverage.rst](doc/coverage.rst).
- `sqs_vqm` meets 533 MHz at its three shipped sizes only by the layout
  repair estimate of synthesis (10, 1 and 1 ps). Its netlist as written
  misses by 178.5 ps at 1024/64/15, 73.0 ps at 64/1/1 and 331.2 ps at
  4096/128/63, worst at the round-robin mask of the scheduler's queue pick,
  the doorbell error flag of `sqs_vqm_host`, and the state registers of
  `sqs_vqm_fn` from the controller state input, which fans out to every VF
  (`make synth SYNTH_TOP=sqs_vqm ...`, syn/README.rst).
- After a queue clear the scheduler clamps at zero the counts that returns and
  releases of older grants would take below it. Its assertions on count wraps
  are relaxed from the clear until the next grant.
- The reference model of the queue manager lets a VF's CSTS levels and
  FN_STATUS trail its state by 24 cycles plus one per function, because the
  specification gives only the earliest cycle in which a teardown with nothing
  to delete ends.
- The reference model of the queue manager counts FN_FATAL for a fatal event
  taken in SHN_DONE or FAILED when a later teardown ends in FAILED, which the
  specification does not. No test reaches the case.
- `sqs_vqm_host` keeps the head or tail written by a doorbell checked in the
  cycle before a create of the same queue. The queue table never creates a
  queue that was live in the cycle before, so the block does not reach it.
- Above 15 VFs the random system test runs mostly commands without data, SQs
  of at most 16 entries and a SHN_TIMEOUT of 6,000 cycles, because the data
  engines cannot keep up with 64 hosts. At NUM_VF 63 each function has one I/O
  queue, and not every VF is reset in one run.
- The unit tests of `sqs_vqm_cpl` and `sqs_vqm_csr` check the posted tails,
  the CPL_DROP count, the interrupt output, the shutdown timeout and the
  counters after quiet cycles only, so a lag of one cycle there is not seen.
  No test reaches the saturation of a 32-bit counter. The unit tests of
  `sqs_vqm_fn` and `sqs_vqm_cmd` run at the default sizes only.
- The equivalence proofs of mutant m50 start from registers at 0 with
  undefined bits tied to 0, which is weaker than the other proofs, because a
  proof from an unknown state had not ended after 10 minutes at 15 VFs.
- The specification gives no bound on the cycles from the end of a normal
  shutdown wait to the first cycle of the teardown. The function-reset engine
  takes three, and the reference model allows three, so a doorbell taken in
  between is checked against the state the model predicts.
- CI is aimed at half an hour on 8 cores. A whole `.ci/run` of this release
  took 2,105 seconds on 8 cores, `make coverage` being the
  longest target. Two attempts were made earlier (coverage builds shared per
  size, then one jobserver over every target).
- In Verilator, `vqm_host` stops on its check that each VF keeps its own
  registers after a write to every VF. The unit tests of `sqs_vqm_host` and
  `sqs_vqm_map` sample the ready or done of a write in the clock edge that
  takes it, without a clocking block, which Verilator orders differently from
  the project simulator. Both tests and their `_small` and `_large` forms are
  marked `known_issue_verilator` until their drivers are made race-free.
- `sqs_vqm` has no formal proofs yet, and no layout.
- In the system testbench of `sqs_vqm` a test posts its APB requests on the
  clock edge at which the models are stepped, and the two simulators order
  the two differently, so one seed gives different traffic in each from
  about cycle 40 on. A pass at a seed in one simulator says nothing of that
  seed in the other.
- A review of the units of `sqs_vqm` for values held while an output waits
  found three that are used later without the rules that changed meanwhile,
  none of them covered by a test yet. A CQ head held on `o_cqh` is still
  passed to the CQ post engine after its CQ was deleted and created again,
  because neither DELETE_CQ nor the create waits for it. An admin context
  offered on `o_actx` for an enabling VF stays offered after the VF's
  teardown starts, and is taken in RESETTING or DISABLED, which the reference
  model reports; the enable and the trigger can also meet in one cycle so
  that the context is first offered in RESETTING. A firmware command that
  passed its check while its VF was READY and waits in the merge is passed to
  Squaresail-ERU after the VF's teardown started, and the teardown then
  deletes what it created. The specification gives no rule for any of the
  three cases.
- `eru_delete_under_load` holds the walk steps to the bound that the main
  lane's turn gives, but allows 32 cycles beyond it for the done entry,
  because the specification gives the latencies from the fence to the first
  walk step and from the last step to the done entry in no cycles.
- `eru_recreate_stale` reads the last queue-control entry right after a
  create, which holds only while the fetch engine model takes every
  queue-control command at once, and the other tests that wait for open
  bursts with the shared 5,000-cycle bound can time out at other seeds under
  heavy load.
- A CQ head doorbell of the PF checked next to a queue clear makes the
  reference model report an `o_cqh` with no valid doorbell, on the RTL before
  the clear rule of the posted tails too. `vqm_cpl_at_clear` stops head
  doorbells before its burst to stay off the case, which is undecided.

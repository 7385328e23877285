# Squaresail-ERU

Squaresail-ERU is the reset and error-recovery engine of an NVMe controller.
It keeps one record for every command in flight (up to 1,024 across 64 I/O
queue pairs and the admin queue), sits in line on the descriptor, done and
completion streams so that it can cancel any command, fence any queue and drop
stale traffic, and watches the AXI port of every engine through passive taps.
It tears down one queue while the others run, cancels single commands, and
quiesces and resets the fetch, data, CQ post and MSI-X engines in a fixed
order without cutting an AXI transaction. It moves no data itself.

This is release 1.0. The ports, registers and rules are specified in
[doc/interface.rst](doc/interface.rst), the faults found when the architecture
was reviewed in [doc/design_review.rst](doc/design_review.rst), the test plan
in [doc/verification.rst](doc/verification.rst), and the firmware's register
map in [sw/sqs_eru_regs.h](sw/sqs_eru_regs.h).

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

## Use

```
make lint      # Verilator -Wall and slang on every shipped build
make test      # every test of dv/tests.list; SEED, NUM_TAGS, NUM_IOQ, NUM_DMA
make elab      # no latch, loop, undriven or multiply driven net
make formal    # proofs at 4 tags, 2 queues and 1 engine per direction
make coverage  # line, branch and cover-point coverage in Verilator
make mutants   # the deliberate one-line faults of dv/mutants/mutants.tsv
make targets   # only the tests that measure the figures of dv/targets.list
make synth     # ASAP7 synthesis at 1.875 ns
make gls       # gate-level runs of the netlist of make synth
make pnr       # layout, timing and equivalence of each unit (syn/README.rst)
```

`make test SEED=7 NUM_TAGS=64` repeats a random run exactly, and `make test
TEST=name` runs one test. The tools that run each step, and their versions, are
listed in [tools/README.rst](tools/README.rst). CI runs `.ci/run`, which calls
`make lint elab test coverage mutants` with `make formal` running beside them.
Synthesis, the gate-level runs and layout run outside CI.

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
engine-reset tests. Lint and elaboration cover five size sets. Every test also
runs in Verilator under `make coverage`, with the same seeds and checks.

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
| the same with no bursts in flight | `eru_target_delete` | 600 cycles | 390 cycles |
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
| 8 queues deleted and recreated | 285.3 cycles | 767 cycles |

Synthesis on ASAP7 (slow corner, 1.875 ns), measured by `make synth` at each
shipped size on the RTL of this release. The slack is the estimate after
layout repair; synthesis trades spare time for area, so a met clock shows a
small slack. Cells, registers and area by unit are in
[syn/README.rst](syn/README.rst).

| sizes (tags/queues/engines) | make command | slack | area | cells | registers | macros |
| --- | --- | --- | --- | --- | --- | --- |
| 1024/64/4 | `make synth` | 5 ps | 25,061.4 um2 | 145,256 | 31,017 | 22 |
| 64/1/1 | `make synth NUM_TAGS=64 NUM_IOQ=1 NUM_DMA=1` | 8 ps | 7,945.3 um2 | 54,616 | 16,014 | 0 |
| 4096/128/8 | `make synth NUM_TAGS=4096 NUM_IOQ=128 NUM_DMA=8` | 19 ps | 76,828.3 um2 | 313,004 | 59,602 | 137 |
| 64/128/8 | `make synth NUM_TAGS=64 NUM_IOQ=128 NUM_DMA=8` | 32 ps | 28,236.0 um2 | 217,366 | 45,654 | 1 |
| 4096/1/1 | `make synth NUM_TAGS=4096 NUM_IOQ=1 NUM_DMA=1` | 12 ps | 38,538.0 um2 | 116,917 | 23,780 | 88 |

`make gls` runs the netlist of `make synth` at 1024/64/4 in the simulator with
the platform's cell models: the top-level test `traffic` passes with its
scoreboard, and a start from unknown register values leaves reset with every
control output known.

Layout (`make pnr`) runs unit by unit under OpenROAD-flow-scripts on ASAP7,
because the whole block is far past the 40,000 cells that a layout run takes
here. `sqs_tag` runs at 1024/16/4 (all 1,024 entries and its 22 macros, a
quarter of the queues) and `sqs_dmq` at 1024/64/3, because each is past
40,000 cells alone at the default sizes; the other five units run at the
default sizes. Six units route with no DRC violation and no negative setup or
hold slack at the slow and fast corners at 1.875 ns, and every routed netlist,
`sqs_tag`'s included, is proved equal to its RTL. `sqs_tag` does not route
clean (see the known issues). The figures of each unit are in
[syn/README.rst](syn/README.rst).

| unit | size | cells | WC setup / hold | BC setup / hold | DRC | equivalence |
| --- | --- | --- | --- | --- | --- | --- |
| sqs_rst | 1024/64/4 | 1,581 | 726.0 / 18.6 ps | 894.5 / 29.0 ps | 0 | proved |
| sqs_csr | 1024/64/4 | 5,541 | 489.3 / 28.0 ps | 762.5 / 32.5 ps | 0 | proved |
| sqs_tdn | 1024/64/4 | 6,446 | 691.2 / 9.3 ps | 849.1 / 32.5 ps | 0 | proved |
| sqs_qctx | 1024/64/4 | 12,399 | 670.0 / 34.8 ps | 790.6 / 20.5 ps | 0 | proved |
| sqs_evt | 1024/64/4 | 34,185 | 359.4 / 30.6 ps | 631.4 / 11.5 ps | 0 | proved |
| sqs_dmq | 1024/64/3 | 38,745 | 761.4 / 20.0 ps | 832.2 / 9.2 ps | 0 | proved |
| sqs_tag | 1024/16/4 | 45,687 | 298.5 / 44.1 ps (placement estimate) | 561.5 / 12.6 ps (placement estimate) | 403 | proved |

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

`make coverage` measures the RTL in Verilator over the whole test list
([doc/coverage.rst](doc/coverage.rst)): 99.8% of its line points (438 of 439)
and 99.2% of its branch points (589 of 594) as Verilator counts them, against
the 90% required, with 6 exclusions, each with its reason. Every test of the
list passes in Verilator as in the project simulator. Of the 357 bins of the
test plan's cover points, 322 are hit and 35 are excluded with their reasons.

`make mutants` applies each of the 30 deliberate one-line faults of
`dv/mutants/mutants.tsv` to a copy of the tree: 24 are caught by their tests,
5 are proved equivalent to the design with eqy, and 1 is waived with its
reason ([dv/mutants/README.rst](dv/mutants/README.rst)).

Each CI target was timed alone at `JOBS=4` on a machine of 8 cores shared with
other work, so the times depend on that load (the load average is given in
parentheses). The CPU time is the sum over every process of the target.

| make command | time | CPU time | load average |
| --- | --- | --- | --- |
| `make lint JOBS=4` | 102 s | 54 s | 23 |
| `make elab JOBS=4` | 5 s | 3 s | 16 |
| `make formal JOBS=4` | 555 s | 379 s | 41 |
| `make test JOBS=4` | 1,181 s | 2,203 s | 59 |
| `make coverage JOBS=4` | 4,736 s | 9,009 s | 42 |
| `make mutants JOBS=4` | 1,160 s | 821 s | 41 |

`.ci/run` was not run as a whole. Not run for this release: a
layout of the whole block in one piece, layouts of `sqs_tag` and `sqs_dmq` at
their default sizes, DRC and LVS beyond the router's own checks (the PDK has no
sign-off deck for ASAP7), and gate-level runs of the routed netlists.

## Known issues

- `make pnr-sqs_tag` fails, so `make pnr` stops at that unit (`make -k pnr`
  runs the others). At 1024/16/4 the router leaves 403 violations, 42 of them
  shorts, at the M4 pin edges of the 22 fakeregfile_128x64 macros, whose
  signal pins sit 0.024 um from the macro's own M4 power rails. This is the
  best of six floorplans tried. The shorts make extraction refuse the layout,
  so its slacks are placement estimates.
- A RESET_ENGINE whose engine never raises or never lowers its reset done, or
  never lowers its quiesce acknowledge, waits until a controller reset. Only
  the controller sequence has timeouts on those waits.
- The specification leaves open the result of a RESET_ENGINE pushed while a
  controller reset sequence runs, and of one taken in the cycle a normal
  shutdown starts; the tests accept any result there.
- `sqs_dmq` indexes its busy-report registers past their end when NUM_DMA is
  not a power of two (synthesis warns at 3). The shipped sizes 1, 4 and 8 are
  not affected.
- The reference model cannot see the table's output buffers. After two error
  reports of one engine meet while those outputs are busy, it accepts a
  controller-fatal event for the rest of the run.
- The fatal fence latency is measured with one error at a time, at the default
  sizes only, and the table's insert and unlink rate on one queue with every
  output ready.
- The top-level test `eru_rst_n` stops its models one clock edge before it
  idles the inputs, a pattern that made another test fail in Verilator. It
  passes in both simulators today only by event order.
- The specification does not say what an APB access does that spans
  `i_rst_n`. Such an access trips the assertion `a_addr_stable`.
- The CI time on 8 free cores is not measured. The CPU times of the targets
  other than `make formal`, which runs beside them, add up to 202 minutes on
  the shared machine, which would keep 8 cores busy for 25 minutes, close to
  the half hour aimed at. `make coverage` takes three quarters of that CPU
  time. A machine with 2 cores will take several times as long.
- Six points of the RTL were not reached in the measured `make coverage` run.
  One is reached by `eru_qctl_wait`, added since, one cannot be reached, and
  the others wait for tests. They are listed with their reasons in
  [doc/coverage.rst](doc/coverage.rst).
- The specification does not say what a controller-fatal event does that is
  taken in the cycle a CC write sets EN in DISABLED. The block stays FATAL and
  never sets CSTS.RDY, and the reference model expects the controller to be
  enabled, so no test times a fatal event against the enabling write.
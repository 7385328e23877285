# Squaresail-ERU

Squaresail-ERU is the reset and error-recovery engine of an NVMe controller.
It keeps one record for every command in flight (up to 1,024 across 64 I/O
queue pairs and the admin queue), sits in line on the descriptor, done and
completion streams so that it can cancel any command, fence any queue and drop
stale traffic, and watches the AXI port of every engine through passive taps.
It tears down one queue while the others run, cancels single commands, and
quiesces and resets the fetch, data, CQ post and MSI-X engines in a fixed
order without cutting an AXI transaction. It moves no data itself.

The ports, registers and rules are specified in
[doc/interface.rst](doc/interface.rst), the faults found when the architecture
was reviewed in [doc/design_review.rst](doc/design_review.rst), and the
firmware's register map in [sw/sqs_eru_regs.h](sw/sqs_eru_regs.h).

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
  slots.
- Controller reset by CC.EN, NSSR and FLR, normal and abrupt shutdown, and
  controller-fatal events, with every engine quiesced and reset in the order
  fetch, read engines, write engines, CQ post, MSI-X.
- Event capture from the AXI taps, parity flags and watchdogs, a firmware
  severity table, and a 64-entry timestamped log.

## Use

```
make lint      # Verilator -Wall and slang on every shipped build
make test      # every test of dv/tests.list; SEED, NUM_TAGS, NUM_IOQ, NUM_DMA
make elab      # no latch, loop, undriven or multiply driven net
make synth     # ASAP7 synthesis at 1.875 ns
make gls       # gate-level runs of the netlist of make synth
make pnr       # layout, timing and equivalence of each unit (syn/README.rst)
make formal    # proofs at 4 tags, 2 queues and 1 engine per direction
make targets   # only the tests that measure the figures of dv/targets.list
make mutants   # the deliberate one-line faults of dv/mutants/mutants.tsv
```

`make test SEED=7 NUM_TAGS=64` repeats a random run exactly, and `make test
TEST=name` runs one test. The tools that run each step, and their versions, are
listed in [tools/README.rst](tools/README.rst). CI runs `.ci/run`, which calls
`make lint elab formal test mutants`.

## Tests

`dv/tests.list` holds every test that `make test` and CI run: unit tests of
the shared pieces (`dv/unit`), the in-flight table's own testbench with its
reference model (`dv/tag`, [dv/tag/README.rst](dv/tag/README.rst)), and the
top-level testbench with neighbor models, a transaction-level reference model
and the invariant checkers (`dv/tb`, `dv/model`, `dv/tests`,
[dv/tb/README.rst](dv/tb/README.rst)). Most tests run at the default sizes
(1,024 tags, 64 I/O queues, 4 engines per direction). The size extremes run in
CI too: 64 tags in most of the table's tests and several top-level ones,
4,096 tags with 128 queues and 8 engines per direction in a random and a queue
test at the top and in the table's random test, and 64 tags with 1 queue and
1 engine per direction in a random, a reset and the table's random test.
Lint and elaboration cover five size sets. A CI run (`.ci/run`) took 471 s on
8 cores.

The tests that measure the targets of the requirements are in the list too.
A test prints each figure it measures as a line `FIGURE name value unit`, and
`make test` ends with a table of every figure printed in the run, with the test
that measured it. A test named in `dv/targets.list` fails when it leaves out a
figure listed there or when the figure misses the bound given there, which is
the one the requirements or the specification state. `make targets` runs only
these tests. Of the three cycle target tests, the isolation test takes longest
(97 s with two tests at a time, 296 s in a run of the whole list three at a
time on a busy machine), and the reset and delete tests take under 35 s each.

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
| completions of 56 queues while 8 are deleted and recreated, against a baseline, 200,000 cycles | `eru_target_isolation` | within 3% | -0.0% |
| CSTS.CFS and `o_gfence` after a fatal SLVERR or DECERR on a tap, worst case of each kind of engine | `eru_fatal_fence` | 8 cycles | 3 cycles for every kind |
| inserts and unlinks of the in-flight table, one queue, 3,000 cycles after a warm-up of 64 | `tag_throughput`, `tag_throughput_1024` | 1 each per cycle | 1.000 each per cycle, both in every cycle |

The isolation test offers 85% of the link in each direction. The command
latency of its 56 untouched queues, from the insert handshake to the
completion taken on `o_cqe`, is measured in both runs:

| run | mean | 99th percentile |
| --- | --- | --- |
| baseline | 297.1 cycles | 954 cycles |
| 8 queues deleted and recreated | 285.3 cycles | 767 cycles |

Synthesis on ASAP7 (slow corner, 1.875 ns), measured by `make synth` on the
RTL of this release:

| sizes (tags/queues/engines) | slack after layout repair (estimate) | area | cells | macros |
| --- | --- | --- | --- | --- |
| 1024/64/4 (`make synth`) | 16 ps | 24,901.3 um2 | 144,746 | 22 |
| 4096/128/8 (`make synth NUM_TAGS=4096 NUM_IOQ=128 NUM_DMA=8`) | 10 ps | 76,708.8 um2 | 311,427 | 137 |

The other shipped sizes were measured on an earlier revision of the RTL and
are in [syn/README.rst](syn/README.rst). Synthesis trades spare time for area,
so a met clock shows a small slack.

`make formal` proves at 4 tags, 2 queues and 1 engine per direction that the
in-flight table keeps its per-queue lists consistent, ends every command
exactly once, never frees a tag with bursts in flight and walks each list
without skipping or repeating a tag; that engines are reset strictly in stage
order, never with a burst on their tap, also when a controller reset takes
over a single-engine reset; that every firmware command gets exactly one done
entry, at the latest 12 cycles into a controller reset, and no slot runs two
walks; and that the firmware FIFOs lose, duplicate and reorder nothing. Every
proof is unbounded ([formal/README.rst](formal/README.rst)). The properties of
the last three also run as assertions in every top-level test.

`make mutants` applies each of the 30 deliberate one-line faults of
`dv/mutants/mutants.tsv` to a copy of the tree: 24 are caught by their tests,
5 are proved equivalent to the design with eqy, and 1 is waived with its
reason ([dv/mutants/README.rst](dv/mutants/README.rst)).

## Known issues

- At 4,096 tags, 128 queues and 8 engines per direction the path from a
  request input through the main-lane arbiter to the live-value table read of
  `sqs_tag` has little margin in synthesis and has been seen to miss by 33 ps
  on an earlier revision.
- An engine reset request can rise one cycle after a controller reset has
  started, when RESET_ENGINE and NSSR or FLR meet, before the fetch stage has
  been reset (`eru_reset_nssr` at seed 29 with 64 tags, 1 queue and 1 engine
  per direction). No burst is cut, but the reset order is broken.
- Line and branch coverage is not measured yet, and no layout (`make pnr`) has
  been run.
- The top-level test list takes about 5 minutes on 8 cores and about 20 on 2,
  beyond the 10 minutes aimed at for CI.

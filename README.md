# Squaresail-ERU

Squaresail-ERU is the reset and error-recovery engine of an NVMe controller.
It tracks up to 1,024 commands in flight across 64 I/O queue pairs and the
admin queue, tears down one queue while the others run, cancels single
commands, and quiesces and resets the fetch, data, CQ post and MSI-X engines in
a fixed order. The ports and registers are specified in
[doc/interface.rst](doc/interface.rst).

## State

The package, the top-level port list, the specification and the shared pieces
(RAM wrappers with the macro model, FIFO, arbiter, register slice,
synchronizer) are in place with unit tests. The units of the block are not in
the repository yet, so the block itself does not build.

## Use

```
make lint      # Verilator -Wall and slang on every shipped build
make test      # every test of dv/tests.list; SEED, NUM_TAGS, NUM_IOQ, NUM_DMA
make elab      # no latch, loop, undriven or multiply driven net
make synth     # ASAP7 synthesis at 1.875 ns
```

`make test SEED=7 NUM_TAGS=64` repeats a random run exactly. The tools that run
each step, and their versions, are listed in [tools/README.rst](tools/README.rst).

## Known issues

- The units sqs_tag, sqs_qctx, sqs_rst, sqs_tdn, sqs_dmq, sqs_evt and sqs_csr
  are not in the repository, so no top-level port works yet.

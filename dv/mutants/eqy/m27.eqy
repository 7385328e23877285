# the extra loop pass writes fields that a later loop overwrites or that already
# hold the value written, so the mutant is combinationally equal and the
# unchanged submodules are black boxes. Each register and output is proved in
# a partition of its own, since one partition of the whole unit no longer ends
# in reasonable time.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top sqs_evt rtl/sqs_pkg.sv rtl/sqs_ram_1r1w.sv rtl/sqs_fifo.sv rtl/sqs_rr_arb.sv rtl/sqs_evt_abt.sv rtl/sqs_evt_log.sv rtl/sqs_evt_fn.sv rtl/sqs_evt_qwdg.sv rtl/sqs_evt.sv
prep -top sqs_evt
blackbox sqs_evt_abt* sqs_evt_log* sqs_evt_fn* sqs_evt_qwdg*
hierarchy -top sqs_evt

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top sqs_evt rtl/sqs_pkg.sv rtl/sqs_ram_1r1w.sv rtl/sqs_fifo.sv rtl/sqs_rr_arb.sv rtl/sqs_evt_abt.sv rtl/sqs_evt_log.sv rtl/sqs_evt_fn.sv rtl/sqs_evt_qwdg.sv build/mutants/m27/rtl/sqs_evt.sv
prep -top sqs_evt
blackbox sqs_evt_abt* sqs_evt_log* sqs_evt_fn* sqs_evt_qwdg*
hierarchy -top sqs_evt

[strategy sat]
use sat
depth 1

# The extra loop pass only comes when the span reaches NUM_PQ, and a shift by
# the whole width adds no bit, so the mutant is combinationally equal and the
# arbiter is a black box.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top sqs_vqm_sched_pick rtl/sqs_pkg.sv rtl/sqs_vqm_pkg.sv rtl/sqs_rr_arb.sv rtl/sqs_vqm_sched_pick.sv
prep -top sqs_vqm_sched_pick
blackbox sqs_rr_arb*
hierarchy -top sqs_vqm_sched_pick

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top sqs_vqm_sched_pick rtl/sqs_pkg.sv rtl/sqs_vqm_pkg.sv rtl/sqs_rr_arb.sv build/mutants/m37/rtl/sqs_vqm_sched_pick.sv
prep -top sqs_vqm_sched_pick
blackbox sqs_rr_arb*
hierarchy -top sqs_vqm_sched_pick

[collect *]
group *

[strategy sat]
use sat
depth 2

# the extra loop pass writes pq_elig one past its last index, which changes no
# bit, so the mutant is combinationally equal and the pick is a black box
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top sqs_vqm_sched rtl/sqs_pkg.sv rtl/sqs_vqm_pkg.sv rtl/sqs_rr_arb.sv rtl/sqs_vqm_sched_pick.sv rtl/sqs_vqm_sched.sv
prep -top sqs_vqm_sched
blackbox sqs_vqm_sched_pick*
hierarchy -top sqs_vqm_sched

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top sqs_vqm_sched rtl/sqs_pkg.sv rtl/sqs_vqm_pkg.sv rtl/sqs_rr_arb.sv rtl/sqs_vqm_sched_pick.sv build/mutants/m36/rtl/sqs_vqm_sched.sv
prep -top sqs_vqm_sched
blackbox sqs_vqm_sched_pick*
hierarchy -top sqs_vqm_sched

[collect *]
group *

[strategy sat]
use sat
depth 2

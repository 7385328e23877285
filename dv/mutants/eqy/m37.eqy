# The extra loop pass comes only where NUM_PQ is a power of two, which among
# the shipped sizes is 64/1/1 (NUM_PQ is 2), so the proof runs at that size.
# A shift by the whole width adds no bit, so the mutant is combinationally
# equal, and at the other sizes both loops end after the same passes. The
# arbiter is a black box.
[gold]
read_slang -D SYNTHESIS -D SQS_NUM_VF=1 -D SQS_NUM_IOQ=1 -D SQS_NUM_TAGS=64 --keep-hierarchy --top sqs_vqm_sched_pick rtl/sqs_pkg.sv rtl/sqs_vqm_pkg.sv rtl/sqs_rr_arb.sv rtl/sqs_vqm_sched_pick.sv
prep -top sqs_vqm_sched_pick
blackbox sqs_rr_arb*
hierarchy -top sqs_vqm_sched_pick

[gate]
read_slang -D SYNTHESIS -D SQS_NUM_VF=1 -D SQS_NUM_IOQ=1 -D SQS_NUM_TAGS=64 --keep-hierarchy --top sqs_vqm_sched_pick rtl/sqs_pkg.sv rtl/sqs_vqm_pkg.sv rtl/sqs_rr_arb.sv build/mutants/m37/rtl/sqs_vqm_sched_pick.sv
prep -top sqs_vqm_sched_pick
blackbox sqs_rr_arb*
hierarchy -top sqs_vqm_sched_pick

[collect *]
group *

[strategy sat]
use sat
depth 2

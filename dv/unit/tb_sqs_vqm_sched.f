../../rtl/sqs_pkg.sv
../../rtl/sqs_rr_arb.sv
../../rtl/sqs_vqm_pkg.sv
../../rtl/sqs_vqm_sched_pick.sv
../../rtl/sqs_vqm_sched.sv
../../rtl/sqs_vqm_qtbl.sv
tb_sqs_vqm_sched.sv

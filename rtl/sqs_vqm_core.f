sqs_vqm_pkg.sv
sqs_vqm_map.sv
sqs_vqm_host.sv
sqs_vqm_sched_pick.sv
sqs_vqm_sched.sv
sqs_vqm_scan.sv
sqs_vqm_fn.sv
sqs_vqm_qtbl.sv
sqs_vqm_cmd.sv
sqs_vqm_cpl.sv
sqs_vqm_csr.sv
sqs_vqm.sv

sqs_pkg.sv
-F sqs_common.f
-F sqs_tag.f
sqs_qctx.sv
sqs_rst.sv
sqs_tdn_slot.sv
sqs_tdn_qf.sv
sqs_tdn_head.sv
sqs_tdn_merge.sv
sqs_tdn.sv
sqs_dmq_tap.sv
sqs_dmq.sv
sqs_evt_abt.sv
sqs_evt_log.sv
sqs_evt_fn.sv
sqs_evt_qwdg.sv
sqs_evt.sv
sqs_csr.sv
sqs_eru.sv

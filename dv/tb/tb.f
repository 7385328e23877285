-F tb_core.f
../../formal/sqs_fifo_props.sv
../../formal/sqs_fifo_bind.sv
../../formal/sqs_dmq_props.sv
../../formal/sqs_dmq_bind.sv
../../formal/sqs_tdn_props.sv
../../formal/sqs_tdn_bind.sv
-F ../cov/cov_eru.f

sqs_sync.sv
sqs_ram_1r1w.sv
sqs_ram_2w1r.sv
sqs_fifo.sv
sqs_rr_arb.sv
sqs_reg_slice.sv

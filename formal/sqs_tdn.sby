[tasks]
once
flush
room
walks

[options]
mode prove
once: depth 12
flush: depth 16
room: depth 3

[engines]
~walks: smtbmc yices
walks: abc pdr

[script]
once: read_slang -D SYNTHESIS -D FORMAL -D SQS_FV_GROUP=1 -D SQS_NUM_TAGS=4 -D SQS_NUM_IOQ=1 -D SQS_NUM_DMA=1 --top fv_sqs_tdn sqs_pkg.sv sqs_rr_arb.sv sqs_reg_slice.sv sqs_fifo.sv sqs_tdn_qf.sv sqs_tdn_slot.sv sqs_tdn_head.sv sqs_tdn_merge.sv sqs_tdn.sv sqs_tdn_props.sv fv_sqs_tdn.sv
flush: read_slang -D SYNTHESIS -D FORMAL -D SQS_FV_GROUP=2 -D SQS_NUM_TAGS=4 -D SQS_NUM_IOQ=1 -D SQS_NUM_DMA=1 --top fv_sqs_tdn sqs_pkg.sv sqs_rr_arb.sv sqs_reg_slice.sv sqs_fifo.sv sqs_tdn_qf.sv sqs_tdn_slot.sv sqs_tdn_head.sv sqs_tdn_merge.sv sqs_tdn.sv sqs_tdn_props.sv fv_sqs_tdn.sv
room: read_slang -D SYNTHESIS -D FORMAL -D SQS_FV_GROUP=3 -D SQS_NUM_TAGS=4 -D SQS_NUM_IOQ=1 -D SQS_NUM_DMA=1 --top fv_sqs_tdn sqs_pkg.sv sqs_rr_arb.sv sqs_reg_slice.sv sqs_fifo.sv sqs_tdn_qf.sv sqs_tdn_slot.sv sqs_tdn_head.sv sqs_tdn_merge.sv sqs_tdn.sv sqs_tdn_props.sv fv_sqs_tdn.sv
walks: read_slang -D SYNTHESIS -D FORMAL -D SQS_FV_GROUP=4 -D SQS_NUM_TAGS=4 -D SQS_NUM_IOQ=1 -D SQS_NUM_DMA=1 --top fv_sqs_tdn sqs_pkg.sv sqs_rr_arb.sv sqs_reg_slice.sv sqs_fifo.sv sqs_tdn_qf.sv sqs_tdn_slot.sv sqs_tdn_head.sv sqs_tdn_merge.sv sqs_tdn.sv sqs_tdn_props.sv fv_sqs_tdn.sv
prep -top fv_sqs_tdn
flatten
memory_map
opt -fast
wreduce
opt_clean

[files]
../rtl/sqs_pkg.sv
../rtl/sqs_rr_arb.sv
../rtl/sqs_reg_slice.sv
../rtl/sqs_fifo.sv
../rtl/sqs_tdn_qf.sv
../rtl/sqs_tdn_slot.sv
../rtl/sqs_tdn_head.sv
../rtl/sqs_tdn_merge.sv
../rtl/sqs_tdn.sv
fv_check.svh
sqs_tdn_props.sv
fv_sqs_tdn.sv

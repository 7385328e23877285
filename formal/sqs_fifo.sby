[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -D SQS_NUM_TAGS=4 -D SQS_NUM_IOQ=1 -D SQS_NUM_DMA=1 --top fv_sqs_fw_fifo sqs_pkg.sv sqs_fifo.sv sqs_fifo_props.sv sqs_fifo_bind.sv fv_sqs_fifo.sv fv_sqs_fw_fifo.sv
prep -top fv_sqs_fw_fifo
flatten
memory_map
opt -fast
wreduce
opt_clean

[files]
../rtl/sqs_pkg.sv
../rtl/sqs_fifo.sv
fv_check.svh
sqs_fifo_props.sv
sqs_fifo_bind.sv
fv_sqs_fifo.sv
fv_sqs_fw_fifo.sv

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -D SQS_NUM_TAGS=4 -D SQS_NUM_IOQ=1 -D SQS_NUM_DMA=1 --top fv_sqs_dmq sqs_pkg.sv sqs_rr_arb.sv sqs_dmq_tap.sv sqs_dmq.sv sqs_dmq_props.sv sqs_dmq_bind.sv fv_sqs_dmq.sv
prep -top fv_sqs_dmq
flatten
memory_map
opt -fast
wreduce
opt_clean

[files]
../rtl/sqs_pkg.sv
../rtl/sqs_rr_arb.sv
../rtl/sqs_dmq_tap.sv
../rtl/sqs_dmq.sv
fv_check.svh
sqs_dmq_props.sv
sqs_dmq_bind.sv
fv_sqs_dmq.sv

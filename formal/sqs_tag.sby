[tasks]
props
records
walks
engines
free
cover

[options]
~cover: mode prove
~cover: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
props: read_slang -D SYNTHESIS -D FORMAL -D SQS_FV_GROUP=1 -D SQS_NUM_TAGS=4 -D SQS_NUM_IOQ=1 -D SQS_NUM_DMA=1 --top fv_sqs_tag sqs_pkg.sv sqs_tag_pkg.sv sqs_ram_1r1w.sv sqs_ram_2w1r.sv sqs_fifo.sv sqs_rr_arb.sv sqs_tag_free.sv sqs_tag_list.sv sqs_tag_walk.sv sqs_tag_mem.sv sqs_tag_held.sv sqs_tag_cpl.sv sqs_tag_arb.sv sqs_tag_decide.sv sqs_tag.sv sqs_tag_props.sv sqs_tag_bind.sv fv_sqs_fifo.sv fv_sqs_tag.sv
records: read_slang -D SYNTHESIS -D FORMAL -D SQS_FV_GROUP=2 -D SQS_NUM_TAGS=4 -D SQS_NUM_IOQ=1 -D SQS_NUM_DMA=1 --top fv_sqs_tag sqs_pkg.sv sqs_tag_pkg.sv sqs_ram_1r1w.sv sqs_ram_2w1r.sv sqs_fifo.sv sqs_rr_arb.sv sqs_tag_free.sv sqs_tag_list.sv sqs_tag_walk.sv sqs_tag_mem.sv sqs_tag_held.sv sqs_tag_cpl.sv sqs_tag_arb.sv sqs_tag_decide.sv sqs_tag.sv sqs_tag_props.sv sqs_tag_bind.sv fv_sqs_fifo.sv fv_sqs_tag.sv
walks: read_slang -D SYNTHESIS -D FORMAL -D SQS_FV_GROUP=3 -D SQS_NUM_TAGS=4 -D SQS_NUM_IOQ=1 -D SQS_NUM_DMA=1 --top fv_sqs_tag sqs_pkg.sv sqs_tag_pkg.sv sqs_ram_1r1w.sv sqs_ram_2w1r.sv sqs_fifo.sv sqs_rr_arb.sv sqs_tag_free.sv sqs_tag_list.sv sqs_tag_walk.sv sqs_tag_mem.sv sqs_tag_held.sv sqs_tag_cpl.sv sqs_tag_arb.sv sqs_tag_decide.sv sqs_tag.sv sqs_tag_props.sv sqs_tag_bind.sv fv_sqs_fifo.sv fv_sqs_tag.sv
engines: read_slang -D SYNTHESIS -D FORMAL -D SQS_FV_GROUP=4 -D SQS_NUM_TAGS=4 -D SQS_NUM_IOQ=1 -D SQS_NUM_DMA=1 --top fv_sqs_tag sqs_pkg.sv sqs_tag_pkg.sv sqs_ram_1r1w.sv sqs_ram_2w1r.sv sqs_fifo.sv sqs_rr_arb.sv sqs_tag_free.sv sqs_tag_list.sv sqs_tag_walk.sv sqs_tag_mem.sv sqs_tag_held.sv sqs_tag_cpl.sv sqs_tag_arb.sv sqs_tag_decide.sv sqs_tag.sv sqs_tag_props.sv sqs_tag_bind.sv fv_sqs_fifo.sv fv_sqs_tag.sv
free: read_slang -D SYNTHESIS -D FORMAL -D SQS_FV_GROUP=5 -D SQS_NUM_TAGS=4 -D SQS_NUM_IOQ=1 -D SQS_NUM_DMA=1 --top fv_sqs_tag sqs_pkg.sv sqs_tag_pkg.sv sqs_ram_1r1w.sv sqs_ram_2w1r.sv sqs_fifo.sv sqs_rr_arb.sv sqs_tag_free.sv sqs_tag_list.sv sqs_tag_walk.sv sqs_tag_mem.sv sqs_tag_held.sv sqs_tag_cpl.sv sqs_tag_arb.sv sqs_tag_decide.sv sqs_tag.sv sqs_tag_props.sv sqs_tag_bind.sv fv_sqs_fifo.sv fv_sqs_tag.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D SQS_FV_GROUP=0 -D SQS_NUM_TAGS=4 -D SQS_NUM_IOQ=1 -D SQS_NUM_DMA=1 --top fv_sqs_tag sqs_pkg.sv sqs_tag_pkg.sv sqs_ram_1r1w.sv sqs_ram_2w1r.sv sqs_fifo.sv sqs_rr_arb.sv sqs_tag_free.sv sqs_tag_list.sv sqs_tag_walk.sv sqs_tag_mem.sv sqs_tag_held.sv sqs_tag_cpl.sv sqs_tag_arb.sv sqs_tag_decide.sv sqs_tag.sv sqs_tag_props.sv sqs_tag_bind.sv fv_sqs_fifo.sv fv_sqs_tag.sv
prep -top fv_sqs_tag
flatten
memory_map
opt -fast
wreduce
opt_clean

[files]
../rtl/sqs_pkg.sv
../rtl/sqs_tag_pkg.sv
../rtl/sqs_ram_1r1w.sv
../rtl/sqs_ram_2w1r.sv
../rtl/sqs_fifo.sv
../rtl/sqs_rr_arb.sv
../rtl/sqs_tag_free.sv
../rtl/sqs_tag_list.sv
../rtl/sqs_tag_walk.sv
../rtl/sqs_tag_mem.sv
../rtl/sqs_tag_held.sv
../rtl/sqs_tag_cpl.sv
../rtl/sqs_tag_arb.sv
../rtl/sqs_tag_decide.sv
../rtl/sqs_tag.sv
fv_check.svh
sqs_tag_props.sv
sqs_tag_bind.sv
fv_sqs_fifo.sv
fv_sqs_tag.sv

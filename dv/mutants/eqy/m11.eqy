[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top sqs_qctx rtl/sqs_pkg.sv rtl/sqs_qctx.sv
prep -top sqs_qctx

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top sqs_qctx rtl/sqs_pkg.sv build/mutants/m11/rtl/sqs_qctx.sv
prep -top sqs_qctx

# cqp_take_r differs only in the cycle after a reset, when every completion
# count is zero, so it and the counts stay inside the proof instead of being cut
[match sqs_qctx]
gold-nomatch cqp_take_r
gate-nomatch cqp_take_r
gold-nomatch cpl_count_r
gate-nomatch cpl_count_r

[collect *]
group *

[strategy sat]
use sat
depth 3

sqs_tag_pkg.sv
sqs_tag_free.sv
sqs_tag_list.sv
sqs_tag_walk.sv
sqs_tag_mem.sv
sqs_tag_held.sv
sqs_tag_cpl.sv
sqs_tag_arb.sv
sqs_tag_decide.sv
sqs_tag.sv

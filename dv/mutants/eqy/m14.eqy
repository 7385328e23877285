[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top sqs_rst_env rtl/sqs_pkg.sv rtl/sqs_sync.sv rtl/sqs_rst.sv dv/mutants/eqy/sqs_rst_env.sv
prep -top sqs_rst_env
flatten

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top sqs_rst_env rtl/sqs_pkg.sv rtl/sqs_sync.sv build/mutants/m14/rtl/sqs_rst.sv dv/mutants/eqy/sqs_rst_env.sv
prep -top sqs_rst_env
flatten

# fatal_taken_r differs only in the cycle after a reset, when the wrapper holds
# i_fatal low as the event unit does
[match sqs_rst_env]
gold-nomatch u_rst.fatal_taken_r
gate-nomatch u_rst.fatal_taken_r

[collect *]
group *

[strategy sat]
use sat
depth 3

[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top sqs_dmq_env rtl/sqs_pkg.sv rtl/sqs_rr_arb.sv rtl/sqs_dmq_tap.sv rtl/sqs_dmq.sv dv/mutants/eqy/sqs_dmq_env.sv
prep -top sqs_dmq_env
blackbox sqs_dmq_tap* sqs_rr_arb*
hierarchy -top sqs_dmq_env
flatten

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top sqs_dmq_env rtl/sqs_pkg.sv rtl/sqs_rr_arb.sv rtl/sqs_dmq_tap.sv build/mutants/m22/rtl/sqs_dmq.sv dv/mutants/eqy/sqs_dmq_env.sv
prep -top sqs_dmq_env
blackbox sqs_dmq_tap* sqs_rr_arb*
hierarchy -top sqs_dmq_env
flatten

# quiesce_all_r and the edges taken from it differ only in the cycle after a
# reset, when the wrapper holds i_quiesce_all and i_eng_rst_valid low as
# sqs_rst and sqs_tdn do
[match sqs_dmq_env]
gold-nomatch u_dmq.quiesce_all_r
gate-nomatch u_dmq.quiesce_all_r
gold-nomatch u_dmq.quiesce_rise
gate-nomatch u_dmq.quiesce_rise
gold-nomatch u_dmq.quiesce_fall
gate-nomatch u_dmq.quiesce_fall

[collect *]
group *

[strategy sat]
use sat
depth 3

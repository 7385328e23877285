[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top sqs_vqm_cpl_env rtl/sqs_pkg.sv rtl/sqs_vqm_pkg.sv rtl/sqs_vqm_cpl.sv dv/mutants/eqy/sqs_vqm_cpl_env.sv
prep -top sqs_vqm_cpl_env
flatten

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top sqs_vqm_cpl_env rtl/sqs_pkg.sv rtl/sqs_vqm_pkg.sv build/mutants/m58/rtl/sqs_vqm_cpl.sv dv/mutants/eqy/sqs_vqm_cpl_env.sv
prep -top sqs_vqm_cpl_env
flatten

# rel_dropped_r differs from the first reset until the first release, while
# rel_valid is low, so it and the flag it drives stay inside the proof
[match sqs_vqm_cpl_env]
gold-nomatch u_cpl.rel_dropped_r
gate-nomatch u_cpl.rel_dropped_r
gold-nomatch u_cpl.o_rel_dropped
gate-nomatch u_cpl.o_rel_dropped
gold-nomatch rel_dropped
gate-nomatch rel_dropped

[collect *]
group *

[strategy sat]
use sat
depth 3

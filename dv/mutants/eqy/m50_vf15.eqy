# i_hw_fn has FN_W bits and NUM_FN is 2**FN_W at this size, so the function
# number never reaches NUM_FN and both compares are always true. Each net is
# proved in a partition of its own by PDR, with every register starting at 0
# and undefined bits tied to 0 in both designs, because the sat strategy
# takes tens of minutes on the register arrays of the unit.
[gold]
read_slang -D SYNTHESIS -D SQS_NUM_VF=15 -D SQS_NUM_IOQ=64 -D SQS_NUM_TAGS=1024 --keep-hierarchy --top sqs_vqm_host rtl/sqs_pkg.sv rtl/sqs_vqm_pkg.sv rtl/sqs_vqm_host.sv
prep -top sqs_vqm_host
setundef -zero
zinit -all

[gate]
read_slang -D SYNTHESIS -D SQS_NUM_VF=15 -D SQS_NUM_IOQ=64 -D SQS_NUM_TAGS=1024 --keep-hierarchy --top sqs_vqm_host rtl/sqs_pkg.sv rtl/sqs_vqm_pkg.sv build/mutants/m50/rtl/sqs_vqm_host.sv
prep -top sqs_vqm_host
setundef -zero
zinit -all

[collect *]
join *

[strategy pdr]
use sby
xprop off
engine abc pdr

+incdir+.
+incdir+../tb
../tb/sqs_eru_if.sv
sqs_vqm_if.sv
../model/sqs_ref_pkg.sv
../model/sqs_scoreboard.sv
../tb/sqs_tb_pkg.sv
vqm_tb_pkg.sv
vqm_tests_pkg.sv
tb_vqm.sv

../../rtl/sqs_pkg.sv
+incdir+.
+incdir+../tests
sqs_eru_if.sv
../model/sqs_ref_pkg.sv
../model/sqs_scoreboard.sv
sqs_tb_pkg.sv
../tests/sqs_tests_pkg.sv
../tests/sqs_review_tests_pkg.sv
../tests/sqs_directed_tests_pkg.sv
tb_top.sv

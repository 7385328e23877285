sqs_ref_pkg.sv
sqs_scoreboard.sv

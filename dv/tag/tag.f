+incdir+.
tag_if.sv
tag_tb_pkg.sv
tb_sqs_tag.sv
-F ../cov/cov_tag.f

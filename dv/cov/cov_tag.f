sqs_cov_tag.sv
sqs_cov_tag_bind.sv

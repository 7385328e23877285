sqs_cov_tag.sv
sqs_cov_evt.sv
sqs_cov_eru.sv
sqs_cov_tag_bind.sv
sqs_cov_evt_bind.sv
sqs_cov_eru_bind.sv

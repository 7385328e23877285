sqs_pkg.sv
-F sqs_common.f
-F sqs_vqm_core.f

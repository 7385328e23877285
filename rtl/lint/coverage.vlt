`verilator_config

// coverage exclusions, each with its reason on the lines above. The ranges are
// line numbers and must be moved with every edit of their file.

// the two-bit sequence and single-reset states use all four codes, so the
// default arms of their cases are never taken
coverage_off -file "*/sqs_dmq.sv" -lines 327
coverage_off -file "*/sqs_dmq.sv" -lines 374

// the lane kind register is loaded only with the five named kinds
coverage_off -file "*/sqs_tag_decide.sv" -lines 281-282

// the head state register is loaded only with its named states
coverage_off -file "*/sqs_tdn_head.sv" -lines 276

// the three-bit slot state uses all eight codes
coverage_off -file "*/sqs_tdn_slot.sv" -lines 136

// The 32-bit age of a queue saturates only after 2^32 cycles without a
// completion, which no simulation reaches. The age is kept in a RAM, so a
// test cannot preset it either.
coverage_off -file "*/sqs_evt_qwdg.sv" -lines 129-130

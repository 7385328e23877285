`verilator_config

// waivers, each with its reason on the line above

// the package serves every unit and the testbench, and each uses only part of it
lint_off -rule UNUSEDPARAM -file "*/sqs_pkg.sv"

// the write strobes are part of the tap bundle that every engine presents, but
// no check of the block needs them
lint_off -rule UNUSEDSIGNAL -file "*/sqs_eru.sv" -match "*i_tap_wstrb*"

// the scheduler finds the queues of a function through the owner table, which
// already reflects every range
lint_off -rule UNUSEDSIGNAL -file "*/sqs_vqm_sched.sv" -match "*i_fn_count*"

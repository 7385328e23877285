`verilator_config

// waivers, each with its reason on the line above

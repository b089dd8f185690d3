`verilator_config

// Design-wide Verilator waivers, each with its reason

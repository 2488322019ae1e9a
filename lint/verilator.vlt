`verilator_config

// Waivers for Verilator, one rule a line with its reason

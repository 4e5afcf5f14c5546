`verilator_config
// Lint waivers, one line each with its reason

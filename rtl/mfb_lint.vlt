`verilator_config
// Lint waivers for both builds, each with its reason

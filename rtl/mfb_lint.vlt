`verilator_config

// Every module includes the shared definitions, and each uses only a few of them
lint_off -rule UNUSEDPARAM -file "*/include/mfb_defs.vh"
lint_off -rule UNUSEDPARAM -file "*/mfb_build.vh"

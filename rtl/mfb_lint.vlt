`verilator_config

// Every module includes the shared definitions whole and uses only a few of them
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'MFB_*"

// The synchronizer's flops take the raw reset asynchronously and drive the core reset by design
lint_off -rule SYNCASYNCNET -file "*mfb_rst_sync.v"

`verilator_config

// Every module includes the shared definitions whole and uses only a few of them
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'MFB_*"
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'VRB_*"

// The synchronizer's flops take the raw reset asynchronously and drive the core reset by design
lint_off -rule SYNCASYNCNET -file "*mfb_rst_sync.v"

// The last column of RAM macros is wider than the word, and its spare read bits are left open
lint_off -rule UNUSEDSIGNAL -file "*mfb_ram_*.v" -match "Bits of signal are not used: 'tile_rdata'*"

// The ring-buffer controller's units include its shared definitions whole in the same way
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'VRB_*"

// The FDMT front end's units include its shared definitions whole in the same way
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'FDMT_*"

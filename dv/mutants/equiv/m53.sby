[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -formal -Iinclude mfb_ram_1r1w.v mfb_coin_pass.v mfb_coin_emit.v gold.v mutant.v
read_verilog -sv -formal -Iinclude mfb_coin_miter.sv
prep -top mfb_coin_miter
memory_map
opt -full

[files]
gold.v
mutant.v
mfb_coin_miter.sv
include/mfb_defs.vh
include/mfb_coin_key.vh
include/mfb_build.vh ../dv/formal/mfb_coin_build.vh
mfb_ram_1r1w.v ../rtl/mfb_ram_1r1w.v
mfb_coin_pass.v ../rtl/mfb_coin_pass.v
mfb_coin_emit.v ../rtl/mfb_coin_emit.v

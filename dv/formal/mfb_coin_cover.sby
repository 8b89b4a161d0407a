[options]
mode cover
depth 34

[engines]
smtbmc yices

[script]
read_slang -DCOIN_COVER -I . mfb_ram_1r1w.v mfb_coin_pass.v mfb_coin_emit.v mfb_coin.v mfb_coin_formal.sv --top mfb_coin_formal
prep -top mfb_coin_formal
memory_map
opt -full
opt_clean

[files]
rtl/mfb_ram_1r1w.v
rtl/mfb_coin_pass.v
rtl/mfb_coin_emit.v
rtl/mfb_coin.v
rtl/include/mfb_coin_key.vh
rtl/include/mfb_defs.vh
mfb_build.vh dv/formal/mfb_coin_build.vh
dv/formal/mfb_coin_formal.sv

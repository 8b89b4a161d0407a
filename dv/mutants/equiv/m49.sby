[tasks]
prove default
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 30
prove: timeout 300
cover: timeout 1800

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DM49 -I . gold.v mutant.v mfb_coin_pass.v mfb_coin_emit.v mfb_ram_1r1w.v fakeregfile_32x46.v coin.sv --top mfb_coin_miter
cover: read_slang -DM49 -DCOVER -I . gold.v mutant.v mfb_coin_pass.v mfb_coin_emit.v mfb_ram_1r1w.v fakeregfile_32x46.v coin.sv --top mfb_coin_miter
prep -top mfb_coin_miter
techmap -map hold.v t:$aldff
memory_map
opt -fast

[files]
gold.v
mutant.v
rtl/mfb_coin_pass.v
rtl/mfb_coin_emit.v
rtl/mfb_ram_1r1w.v
rtl/macros/fakeregfile_32x46.v
coin.sv
hold.v
mfb_defs.vh include/mfb_defs.vh
mfb_coin_key.vh include/mfb_coin_key.vh
mfb_build.vh mfb_coin_build.vh

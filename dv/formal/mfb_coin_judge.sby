[options]
mode bmc
depth 36

[engines]
abc bmc3

[script]
read_slang -DCOIN_JUDGE -DCOIN_MODE_ON -DCOIN_NARROW -DCOIN_PASS_CUT -I . mfb_ram_1r1w.v mfb_coin_pass.v mfb_coin_emit.v mfb_coin.v mfb_coin_formal.sv --top mfb_coin_formal
prep -top mfb_coin_formal
cutpoint w:dut.key_rdata w:dut.u_pass.pass_busy w:dut.u_pass.pass_hit_valid w:dut.u_pass.pass_hit w:dut.u_pass.pass_hit_beam w:dut.u_pass.pass_expired w:dut.u_pass.pass_wb_valid w:dut.u_pass.pass_wb_addr w:dut.u_pass.pass_wb_key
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

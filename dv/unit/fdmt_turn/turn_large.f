+incdir+rtl/include
+incdir+rtl/large
rtl/mfb_ram_sp.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_2048x39.v
rtl/mfb_fdmt_turn.v

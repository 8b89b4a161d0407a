+incdir+rtl/include
+incdir+rtl/large
rtl/mfb_rst_sync.v
rtl/mfb_ram_sp.v
rtl/mfb_ram_1r1w.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_2048x39.v
rtl/mfb_vrb_in.v
rtl/mfb_vrb_wr_addr.v
rtl/mfb_vrb_wr.v
rtl/mfb_vrb_trig_ref.v
rtl/mfb_vrb_trig_sweep.v
rtl/mfb_vrb_trig.v
rtl/mfb_vrb_rd_rule.v
rtl/mfb_vrb_rd_walk.v
rtl/mfb_vrb_rd.v
rtl/mfb_vrb_dump.v
rtl/mfb_vrb_regs.v
rtl/mfb_vrb.v

// The small bank, the small controller's own files and the wrapper that joins them
-f rtl/mfb_small.f
rtl/mfb_vrb_in.v
rtl/mfb_vrb_wr.v
rtl/mfb_vrb_trig.v
rtl/mfb_vrb_rd.v
rtl/mfb_vrb_dump.v
rtl/mfb_vrb_regs.v
rtl/mfb_vrb.v
dv/vrb/tb/vrb_system_tb.v

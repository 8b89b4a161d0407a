+incdir+rtl/include
+incdir+rtl/small
rtl/mfb_rst_sync.v
rtl/mfb_ram_sp.v
rtl/mfb_ram_1r1w.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_2048x39.v
rtl/mfb_fdmt_in.v
rtl/mfb_fdmt_tree_fifo.v
rtl/mfb_fdmt_tree_skid.v
rtl/mfb_fdmt_tree_plan.v
rtl/mfb_fdmt_tree_init.v
rtl/mfb_fdmt_tree_ram.v
rtl/mfb_fdmt_tree_merge.v
rtl/mfb_fdmt_tree.v
rtl/mfb_fdmt_turn.v
rtl/mfb_fdmt_sum_plan.v
rtl/mfb_fdmt_sum_sched.v
rtl/mfb_fdmt_sum_fetch.v
rtl/mfb_fdmt_sum_cache.v
rtl/mfb_fdmt_sum_trial.v
rtl/mfb_fdmt_sum_add.v
rtl/mfb_fdmt_sum.v
rtl/mfb_fdmt_out.v
rtl/mfb_fdmt_regs_count.v
rtl/mfb_fdmt_regs.v
rtl/mfb_fdmt.v

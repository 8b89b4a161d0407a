+incdir+rtl/include
+incdir+rtl/small
rtl/mfb_ram_sp.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_2048x39.v
rtl/mfb_fdmt_sum_plan.v
rtl/mfb_fdmt_sum_sched.v
rtl/mfb_fdmt_sum_fetch.v
rtl/mfb_fdmt_sum_trial.v
rtl/mfb_fdmt_sum_cache.v
rtl/mfb_fdmt_sum_add.v
rtl/mfb_fdmt_sum.v

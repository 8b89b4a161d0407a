+incdir+rtl/include
+incdir+rtl/small
rtl/mfb_rst_sync.v
rtl/mfb_ram_sp.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_2048x39.v
rtl/mfb_ram_1r1w.v
rtl/mfb_ingest.v
rtl/mfb_ctx_crc.v
rtl/mfb_ctx.v
rtl/mfb_dec.v
rtl/mfb_oem_sort32.v
rtl/mfb_norm_div.v
rtl/mfb_norm_stats.v
rtl/mfb_norm_collect.v
rtl/mfb_norm_update.v
rtl/mfb_norm_scale.v
rtl/mfb_norm.v
rtl/mfb_level_bank.v
rtl/mfb_fir_tree.v
rtl/mfb_fir.v
rtl/mfb_sel.v
rtl/mfb_peak_div.v
rtl/mfb_peak_vertex.v
rtl/mfb_peak_tau.v
rtl/mfb_peak.v
rtl/mfb_time.v
rtl/mfb_clus_fifo.v
rtl/mfb_clus_union.v
rtl/mfb_clus_match.v
rtl/mfb_clus_table.v
rtl/mfb_clus_trace.v
rtl/mfb_clus.v
rtl/mfb_bitonic_level.v
rtl/mfb_bitonic_sort.v
rtl/mfb_bitonic_merge.v
rtl/mfb_topk.v
rtl/mfb_coin_pass.v
rtl/mfb_coin_emit.v
rtl/mfb_coin.v
rtl/mfb_out.v
rtl/mfb_regs_ctrl.v
rtl/mfb_regs_count.v
rtl/mfb_regs.v
rtl/mfb_top.v

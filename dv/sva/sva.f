+incdir+dv/sva
dv/sva/mfb_bitonic_merge_checker.sv
dv/sva/mfb_bitonic_sort_checker.sv
dv/sva/mfb_clus_checker.sv
dv/sva/mfb_coin_checker.sv
dv/sva/mfb_ctx_checker.sv
dv/sva/mfb_dec_checker.sv
dv/sva/mfb_drain_checker.sv
dv/sva/mfb_fir_checker.sv
dv/sva/mfb_ingest_checker.sv
dv/sva/mfb_norm_checker.sv
dv/sva/mfb_norm_div_checker.sv
dv/sva/mfb_oem_sort32_checker.sv
dv/sva/mfb_out_checker.sv
dv/sva/mfb_out_ring_checker.sv
dv/sva/mfb_peak_checker.sv
dv/sva/mfb_peak_div_checker.sv
dv/sva/mfb_regs_checker.sv
dv/sva/mfb_regs_ctrl_checker.sv
dv/sva/mfb_sel_checker.sv
dv/sva/mfb_time_checker.sv
dv/sva/mfb_topk_checker.sv
dv/sva/mfb_bind_clus.sv
dv/sva/mfb_bind_coin.sv
dv/sva/mfb_bind_ctx.sv
dv/sva/mfb_bind_filt.sv
dv/sva/mfb_bind_front.sv
dv/sva/mfb_bind_norm.sv
dv/sva/mfb_bind_out.sv
dv/sva/mfb_bind_signoff.sv
dv/sva/mfb_bind_sort.sv

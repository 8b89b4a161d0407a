// Checkers of the normalizer and the top-K list builder
bind mfb_norm mfb_norm_checker u_norm_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .dec_slot_valid    (dec_slot_valid),
    .dec_slot_level    (dec_slot_level),
    .dec_slot_pos      (dec_slot_pos),
    .dec_slot_first    (dec_slot_first),
    .dec_slot_last     (dec_slot_last),
    .dec_slot_bank     (dec_slot_bank),
    .dec_slot_desc     (dec_slot_desc),
    .ctx_ld_valid      (ctx_ld_valid),
    .ctx_ld_bank       (ctx_ld_bank),
    .ctx_wb_valid      (ctx_wb_valid),
    .ctx_wb_beat       (ctx_wb_beat),
    .norm_wb_data      (norm_wb_data),
    .norm_retire_valid (norm_retire_valid),
    .norm_retire_bank  (norm_retire_bank),
    .norm_slot_valid   (norm_slot_valid),
    .norm_slot_level   (norm_slot_level),
    .norm_slot_pos     (norm_slot_pos),
    .norm_slot_first   (norm_slot_first),
    .norm_slot_last    (norm_slot_last),
    .norm_slot_bank    (norm_slot_bank),
    .norm_slot_data    (norm_slot_data),
    .stats_in_valid    (u_stats.stats_in_valid),
    .stats_dist_valid  (u_stats.dist_valid_d2),
    .stats_hold_valid  (u_stats.hold_valid),
    .launch_valid      (launch_valid_s5),
    .launch_seed       (bank_seed[launch_bank_s5]),
    .launch_clipk      (bank_clipk[launch_bank_s5]),
    .launch_count_above(launch_count_above_s5),
    .launch_count_below(launch_count_below_s5)
);

bind mfb_norm_div mfb_norm_div_checker u_norm_div_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .div_start (div_start),
    .div_busy  (div_busy),
    .div_done  (div_done)
);

bind mfb_topk mfb_topk_checker u_topk_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .clus_out_valid  (clus_out_valid),
    .clus_out_ready  (clus_out_ready),
    .clus_out_rec    (clus_out_rec),
    .clus_out_end    (clus_out_end),
    .topk_lst_valid  (topk_lst_valid),
    .topk_lst_ready  (topk_lst_ready),
    .topk_lst_rec    (topk_lst_rec),
    .topk_lst_first  (topk_lst_first),
    .topk_lst_last   (topk_lst_last),
    .topk_cnt_discard(topk_cnt_discard),
    .topk_idle       (topk_idle)
);

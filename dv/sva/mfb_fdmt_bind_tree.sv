// Checkers of the FDMT front end's first stage
bind mfb_fdmt_tree mfb_fdmt_tree_checker u_tree_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .stage_valid  (stage_valid),
    .stage_ready  (stage_ready),
    .stage_value  (stage_value),
    .stage_first  (stage_first),
    .stage_last   (stage_last),
    .stage_odd    (stage_odd),
    .stage_beam   (stage_beam),
    .stage_index  (stage_index),
    .stage_restart(stage_restart),
    .tree_idle    (tree_idle)
);

bind mfb_fdmt_tree_init mfb_fdmt_tree_init_checker u_init_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_ch_valid (in_ch_valid),
    .in_ch_ready (in_ch_ready),
    .in_ch_first (in_ch_first),
    .in_ch_last  (in_ch_last),
    .take        (take),
    .rows_history(rows_history),
    .hist_write  (hist_write),
    .channel     (channel),
    .plan_first  (plan_first),
    .plan_last   (plan_last),
    .c_valid     (c_valid),
    .e_valid     (e_valid),
    .out_count   (out_count)
);

bind mfb_fdmt_tree_merge mfb_fdmt_tree_merge_checker #(
    .LEVEL(LEVEL)
) u_merge_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .src_spec_beam (src_spec_beam),
    .src_spec_index(src_spec_index),
    .half_full     (half_full),
    .half_issued   (half_issued),
    .half_beam     (half_beam),
    .half_index    (half_index),
    .w_half        (w_half),
    .w_take        (w_take),
    .w_hold        (w_hold),
    .w_lower_we    (w_lower_we),
    .w_upper_keep  (w_upper_keep),
    .w_pair_s1     (w_pair_s1),
    .w_pair_s3     (w_pair_s3),
    .w_bank_s3     (w_bank_s3),
    .g_valid       (g_valid),
    .g_half        (g_half),
    .band_load     (band_load),
    .plan_first    (plan_first),
    .issue         (issue),
    .c_valid       (c_valid),
    .c_half        (c_half),
    .r_valid       (r_valid),
    .r_half        (r_half),
    .r_lower_ok    (r_lower_ok),
    .r_upper_ok    (r_upper_ok),
    .r_bank        (r_bank),
    .d_valid       (d_valid),
    .credit        (credit),
    .out_count     (out_count),
    .merge_row_valid(merge_row_valid),
    .out_half      (out_half),
    .head_half     (head_half),
    .merge_plan_err(merge_plan_err)
);

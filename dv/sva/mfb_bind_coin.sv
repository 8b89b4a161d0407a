// Checker of the coincidence stage, with its pass-end and judgement events
bind mfb_coin mfb_coin_checker u_coin_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_coin_mode   (regs_coin_mode),
    .regs_active_beams(regs_active_beams),
    .topk_lst_valid   (topk_lst_valid),
    .topk_lst_ready   (topk_lst_ready),
    .topk_lst_rec     (topk_lst_rec),
    .topk_lst_first   (topk_lst_first),
    .topk_lst_last    (topk_lst_last),
    .coin_lst_valid   (coin_lst_valid),
    .coin_lst_ready   (coin_lst_ready),
    .coin_lst_rec     (coin_lst_rec),
    .coin_lst_first   (coin_lst_first),
    .coin_lst_last    (coin_lst_last),
    .coin_idle        (coin_idle),
    .pass_end         (coin_pass_end),
    .pass_index       (cmp_index),
    .pass_beam        (cmp_beam),
    .judge_end        (coin_judge_end),
    .judge_index      (judge_index),
    .judge_beam       (judge_beam),
    .judge_partial    (judge_partial),
    .latest_clear     (latest_clear),
    .pass_quiet       (!key_read && !key_read_q && !pass_busy && !pass_hit_valid && !pass_wb_valid &&
                       !append_we),
    .coin_trg_valid   (coin_trg_valid)
);

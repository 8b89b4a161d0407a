// Test plan cover points of the coincidence stage, in its unit test and inside the bank
bind mfb_coin mfb_coin_plan_cover u_coin_plan_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_coin_mode (regs_coin_mode),
    .regs_coin_drain(regs_coin_drain),
    .coin_lst_valid (coin_lst_valid),
    .coin_lst_ready (coin_lst_ready),
    .coin_lst_first (coin_lst_first),
    .coin_trg_valid (coin_trg_valid),
    .coin_trg_veto  (coin_trg_veto),
    .judge_end      (coin_judge_end),
    .judge_partial  (judge_partial),
    .lists_waiting  (lists_waiting != 0),
    .keys_expired   ((coin_state == ST_FREE) && (key_free != 0))
);

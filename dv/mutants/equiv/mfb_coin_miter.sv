// Coincidence stage against one of its mutants, from a reset in the first cycle
module mfb_coin_miter (
    input wire clk,
    input wire rst_n,
    input wire [1:0] regs_coin_mode,
    input wire regs_coin_veto,
    input wire [15:0] regs_coin_time,
    input wire [9:0] regs_coin_trial,
    input wire [3:0] regs_coin_beams,
    input wire [3:0] regs_active_beams,
    input wire regs_idle,
    input wire regs_coin_drain,
    input wire topk_lst_valid,
    input wire [255:0] topk_lst_rec,
    input wire topk_lst_first,
    input wire topk_lst_last,
    input wire coin_lst_ready
);
  `include "mfb_defs.vh"

  `define PORTS(p) \
    .clk(clk), .rst_n(rst_n), .regs_coin_mode(regs_coin_mode), .regs_coin_veto(regs_coin_veto), \
    .regs_coin_time(regs_coin_time), .regs_coin_trial(regs_coin_trial), .regs_coin_beams(regs_coin_beams), \
    .regs_active_beams(regs_active_beams), .regs_idle(regs_idle), .regs_coin_drain(regs_coin_drain), \
    .topk_lst_valid(topk_lst_valid), .topk_lst_ready(p``_ready), .topk_lst_rec(topk_lst_rec), \
    .topk_lst_first(topk_lst_first), .topk_lst_last(topk_lst_last), .coin_lst_valid(p``_valid), \
    .coin_lst_ready(coin_lst_ready), .coin_lst_rec(p``_rec), .coin_lst_first(p``_first), \
    .coin_lst_last(p``_last), .coin_trg_valid(p``_trg_valid), .coin_trg_rec(p``_trg_rec), \
    .coin_trg_bank(p``_trg_bank), .coin_trg_veto(p``_trg_veto), .coin_cnt_flag(p``_flag), \
    .coin_cnt_drop(p``_drop), .coin_cnt_partial(p``_partial), .coin_idle(p``_idle)
  wire g_ready, m_ready, g_valid, m_valid, g_first, m_first, g_last, m_last, g_idle, m_idle;
  wire g_trg_valid, m_trg_valid, g_trg_bank, m_trg_bank, g_trg_veto, m_trg_veto, g_partial, m_partial;
  wire [MFB_REC_W-1:0] g_rec, m_rec;
  wire [MFB_TRIG_W-1:0] g_trg_rec, m_trg_rec;
  wire [MFB_COIN_COUNT_W-1:0] g_flag, m_flag, g_drop, m_drop;
  mfb_coin gold (`PORTS(g));
  mfb_coin_mutant gate (`PORTS(m));

  // Lists from top-K start with their header and come only while the bank is enabled, and the
  // registers change only while the stage and the bank are idle, as the register file allows
  reg inside = 1'b0;
  reg [39:0] config_q;
  wire [39:0] config_now = {regs_coin_mode, regs_coin_veto, regs_coin_time, regs_coin_trial, regs_coin_beams,
                            regs_active_beams};
  always @(posedge clk) begin
    config_q <= config_now;
    if (!rst_n) inside <= 1'b0;
    else if (topk_lst_valid && g_ready) inside <= !topk_lst_last;
  end
  always @* begin
    if (topk_lst_valid && g_ready) assume (topk_lst_first == !inside);
    if (topk_lst_valid) assume (!regs_idle);
    if (!first && config_now != config_q) assume (g_idle && regs_idle && !inside);
  end

  // Outputs must agree once reset has been seen, and list and trigger fields only while valid
  reg first = 1'b1;
  reg seen_reset = 1'b0;
  always @(posedge clk) begin
    first <= 1'b0;
    if (!rst_n) seen_reset <= 1'b1;
  end
  always @* if (first) assume (!rst_n);
  always @* begin
    if (seen_reset && rst_n) begin
      assert (g_ready == m_ready && g_valid == m_valid && g_idle == m_idle && g_trg_valid == m_trg_valid);
      assert (g_flag == m_flag && g_drop == m_drop && g_partial == m_partial);
      if (g_valid) assert (g_rec == m_rec && g_first == m_first && g_last == m_last);
      if (g_trg_valid) assert (g_trg_rec == m_trg_rec && g_trg_bank == m_trg_bank && g_trg_veto == m_trg_veto);
    end
  end
endmodule

// Normalizer checks: slot latency, bank life cycle, writeback range, sorter input hold
module mfb_norm_checker (
    clk,
    rst_n,
    dec_slot_valid,
    dec_slot_level,
    dec_slot_pos,
    dec_slot_first,
    dec_slot_last,
    dec_slot_bank,
    dec_slot_desc,
    ctx_ld_valid,
    ctx_ld_bank,
    ctx_wb_valid,
    ctx_wb_beat,
    norm_wb_data,
    norm_retire_valid,
    norm_retire_bank,
    norm_slot_valid,
    norm_slot_level,
    norm_slot_pos,
    norm_slot_first,
    norm_slot_last,
    norm_slot_bank,
    norm_slot_data,
    stats_in_valid,
    stats_dist_valid,
    stats_hold_valid,
    launch_valid,
    launch_seed,
    launch_clipk,
    launch_count_above,
    launch_count_below
);

`include "mfb_defs.vh"

  localparam int LATENCY = 7;
  localparam int BLOCK_CLOCKS = 2 * MFB_SLOTS + 400;

  input logic clk;
  input logic rst_n;
  input logic dec_slot_valid;
  input logic [MFB_LEVEL_W-1:0] dec_slot_level;
  input logic [MFB_POS_W-1:0] dec_slot_pos;
  input logic dec_slot_first;
  input logic dec_slot_last;
  input logic dec_slot_bank;
  input logic [MFB_DESC_W-1:0] dec_slot_desc;
  input logic ctx_ld_valid;
  input logic ctx_ld_bank;
  input logic ctx_wb_valid;
  input logic [MFB_CTX_BEAT_W-1:0] ctx_wb_beat;
  input logic [MFB_CTX_DATA_W-1:0] norm_wb_data;
  input logic norm_retire_valid;
  input logic norm_retire_bank;
  input logic norm_slot_valid;
  input logic [MFB_LEVEL_W-1:0] norm_slot_level;
  input logic [MFB_POS_W-1:0] norm_slot_pos;
  input logic norm_slot_first;
  input logic norm_slot_last;
  input logic norm_slot_bank;
  input logic [MFB_NORM_W-1:0] norm_slot_data;
  input logic stats_in_valid;
  input logic stats_dist_valid;
  input logic stats_hold_valid;
  input logic launch_valid;
  input logic launch_seed;
  input logic [MFB_CLIPK_W-1:0] launch_clipk;
  input logic [$clog2(MFB_STRIDED):0] launch_count_above;
  input logic [$clog2(MFB_STRIDED):0] launch_count_below;

  // Clocks since reset, so that $past never reaches into reset
  int settled;

  // Series seen by the checker on each bank
  logic [1:0] active;
  logic [1:0] ended;
  logic [1:0] seed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 0;
      active  <= '0;
      ended   <= '0;
      seed    <= '0;
    end else begin
      if (settled < LATENCY) settled <= settled + 1;
      if (norm_retire_valid) active[norm_retire_bank] <= 1'b0;
      if (dec_slot_valid && dec_slot_first) begin
        active[dec_slot_bank] <= 1'b1;
        ended[dec_slot_bank]  <= 1'b0;
        seed[dec_slot_bank]   <= dec_slot_desc[MFB_DESC_VERDICT_LSB+:2] == MFB_VERDICT_SEED;
      end
      if (dec_slot_valid && dec_slot_last) ended[dec_slot_bank] <= 1'b1;
    end
  end

  // Slots leave in order after a fixed latency, their position unchanged
  a_slot_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled == LATENCY |-> norm_slot_valid == $past(dec_slot_valid, LATENCY));

  a_slot_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled == LATENCY && norm_slot_valid |->
      norm_slot_level == $past(dec_slot_level, LATENCY) &&
      norm_slot_pos == $past(dec_slot_pos, LATENCY) &&
      norm_slot_first == $past(dec_slot_first, LATENCY) &&
      norm_slot_last == $past(dec_slot_last, LATENCY) &&
      norm_slot_bank == $past(dec_slot_bank, LATENCY));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(norm_slot_valid));

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      norm_slot_valid |-> !$isunknown(norm_slot_data));

  // A seed block outputs zero samples
  a_seed_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      norm_slot_valid && seed[norm_slot_bank] |-> norm_slot_data == '0);

  // Banks: a series starts only on a retired bank, which is never loaded while in use
  a_first_on_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_slot_valid && dec_slot_first |-> !active[dec_slot_bank]);

  a_load_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_ld_valid |-> !active[ctx_ld_bank]);

  // Exactly one retire per series, after its last slot
  a_retire_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      norm_retire_valid |-> active[norm_retire_bank] && ended[norm_retire_bank]);

  a_retire_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_slot_valid && dec_slot_last |-> ##[1:BLOCK_CLOCKS] norm_retire_valid);

  // Writeback data only for requested beats of the normalizer range
  a_wb_outside_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctx_wb_valid || ctx_wb_beat < MFB_CTX_NORM_BEAT || ctx_wb_beat >= MFB_CTX_NORM_BEAT + MFB_LEVELS
      |=> norm_wb_data == '0);

  // The sorter's second-pass hold register is never overwritten while full
  a_hold_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(stats_hold_valid && stats_in_valid && stats_dist_valid));

  c_seed_series :
  cover property (@(posedge clk) disable iff (!rst_n)
      norm_retire_valid && seed[norm_retire_bank]);

  // More than half of the strided set beyond one limit, so the level keeps its unclipped values
  c_clip_fallback :
  cover property (@(posedge clk) disable iff (!rst_n)
      launch_valid && !launch_seed && launch_clipk != 0 &&
      (launch_count_above > MFB_STRIDED / 2 || launch_count_below > MFB_STRIDED / 2));

  c_hold_used :
  cover property (@(posedge clk) disable iff (!rst_n) stats_hold_valid && stats_in_valid);

endmodule

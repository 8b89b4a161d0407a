// Time unit checks: verdict latency, one bundle per slot, retire once per series, the stamp identity
module mfb_time_checker (
    clk,
    rst_n,
    ctx_chk_valid,
    time_verdict_valid,
    time_verdict,
    ctx_wb_valid,
    ctx_wb_beat,
    time_wb_data,
    time_retire_valid,
    peak_slot_valid,
    peak_slot_first,
    peak_slot_last,
    peak_slot_bank,
    peak_slot_desc,
    peak_cand_valid,
    peak_cand_level,
    peak_cand_offset,
    peak_cand_frac,
    peak_cand_gd,
    time_ev_valid,
    time_ev_data,
    time_slot_done,
    time_cnt_block
);

`include "mfb_defs.vh"

  localparam int LATENCY = 4;

  input logic clk;
  input logic rst_n;
  input logic ctx_chk_valid;
  input logic time_verdict_valid;
  input logic [1:0] time_verdict;
  input logic ctx_wb_valid;
  input logic [MFB_CTX_BEAT_W-1:0] ctx_wb_beat;
  input logic [MFB_CTX_DATA_W-1:0] time_wb_data;
  input logic time_retire_valid;
  input logic peak_slot_valid;
  input logic peak_slot_first;
  input logic peak_slot_last;
  input logic peak_slot_bank;
  input logic [MFB_DESC_W-1:0] peak_slot_desc;
  input logic peak_cand_valid;
  input logic [MFB_LEVEL_W-1:0] peak_cand_level;
  input logic [MFB_OFFSET_W-1:0] peak_cand_offset;
  input logic [MFB_FRAC_W-1:0] peak_cand_frac;
  input logic [MFB_GD_W-1:0] peak_cand_gd;
  input logic time_ev_valid;
  input logic [MFB_EV_W-1:0] time_ev_data;
  input logic time_slot_done;
  input logic time_cnt_block;

  // Header index of each bank's series, kept apart from the unit's own copy
  logic [MFB_INDEX_W-1:0] bank_index[2];
  always_ff @(posedge clk) begin
    if (peak_slot_valid && peak_slot_first) begin
      bank_index[peak_slot_bank] <= peak_slot_desc[MFB_DESC_INDEX_LSB+:MFB_INDEX_W];
    end
  end

  // toa = (I << 4) + (((16 * offset) + frac) << L) - ((gd << L) - 8 (2^L - 1)), modulo 2^68
  function automatic logic [MFB_TOA_W-1:0] stamp(
      input logic [MFB_INDEX_W-1:0] index, input logic [MFB_LEVEL_W-1:0] level,
      input logic [MFB_OFFSET_W-1:0] offset, input logic [MFB_FRAC_W-1:0] frac,
      input logic [MFB_GD_W-1:0] gd);
    logic signed [MFB_TOA_W-1:0] fine;
    logic signed [MFB_TOA_W-1:0] delay;
    fine = MFB_TOA_W'(16 * $signed(offset)) + MFB_TOA_W'($signed(frac));
    delay = (MFB_TOA_W'(gd) << level) - MFB_TOA_W'(8 * ((1 << level) - 1));
    return {index, 4'd0} + (fine << level) - delay;
  endfunction

  logic [MFB_INDEX_W-1:0] slot_index;
  assign slot_index = peak_slot_first ? peak_slot_desc[MFB_DESC_INDEX_LSB+:MFB_INDEX_W] :
      bank_index[peak_slot_bank];

  logic [MFB_TOA_W-1:0] want_toa[LATENCY];
  always_ff @(posedge clk) begin
    want_toa[0] <= stamp(slot_index, peak_cand_level, peak_cand_offset, peak_cand_frac,
                         peak_cand_gd);
    for (int stage = 1; stage < LATENCY; stage++) want_toa[stage] <= want_toa[stage-1];
  end

  // Histories cleared by reset, so nothing is compared with a value from before it
  logic [LATENCY-1:0] slot_history;
  logic [1:0] chk_history;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_history <= '0;
      chk_history  <= '0;
    end else begin
      slot_history <= {slot_history[LATENCY-2:0], peak_slot_valid};
      chk_history  <= {chk_history[0], ctx_chk_valid};
    end
  end

  // Series in flight through the unit
  int open_series;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_series <= 0;
    else open_series <= open_series + int'(peak_slot_valid && peak_slot_last) - int'(time_retire_valid);
  end

  // Verdicts
  a_verdict_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_chk_valid |-> ##2 time_verdict_valid);

  a_verdict_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    time_verdict_valid |-> chk_history[1]);

  a_verdict_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    time_verdict_valid |-> time_verdict != 2'd3);

  // Writeback beat 1 only
  a_wb_other_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    !($past(ctx_wb_valid) && $past(ctx_wb_beat) == MFB_CTX_TIME_BEAT) |-> time_wb_data == '0);

  // One bundle per slot at a fixed latency
  a_cand_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n) peak_cand_valid |-> peak_slot_valid);

  a_slot_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    time_slot_done == slot_history[LATENCY-1]);

  a_event_on_slot :
  assert property (@(posedge clk) disable iff (!rst_n) time_ev_valid |-> time_slot_done);

  a_event_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    time_ev_valid |-> time_ev_data[MFB_EV_START_BIT] || time_ev_data[MFB_EV_CAND_BIT] ||
      time_ev_data[MFB_EV_END_BIT]);

  a_short_with_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    time_ev_valid && time_ev_data[MFB_EV_SHORT_BIT] |-> time_ev_data[MFB_EV_END_BIT]);

  // Retire exactly once per series, with its end event
  a_retire_with_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    time_retire_valid |-> time_ev_valid && time_ev_data[MFB_EV_END_BIT] && time_cnt_block);

  a_retire_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    time_ev_valid && time_ev_data[MFB_EV_END_BIT] |-> time_retire_valid);

  a_series_bound :
  assert property (@(posedge clk) disable iff (!rst_n) open_series >= 0 && open_series <= 2);

  // Time of arrival identity
  a_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
    time_ev_valid && time_ev_data[MFB_EV_CAND_BIT] |->
      time_ev_data[MFB_EV_TOA_LSB+:MFB_TOA_W] == want_toa[LATENCY-1]);

  c_stamp : cover property (@(posedge clk) disable iff (!rst_n)
    time_ev_valid && time_ev_data[MFB_EV_CAND_BIT]);
  c_gap : cover property (@(posedge clk) disable iff (!rst_n)
    time_ev_valid && time_ev_data[MFB_EV_GAP_BIT]);
  c_early_peak : cover property (@(posedge clk) disable iff (!rst_n)
    time_ev_valid && time_ev_data[MFB_EV_CAND_BIT] && time_ev_data[MFB_EV_START_BIT]);

endmodule

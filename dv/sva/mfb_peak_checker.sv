// Peak detector checks: fixed latency, candidate alignment and ranges, no candidate out of a restart
module mfb_peak_checker (
    clk,
    rst_n,
    sel_slot_valid,
    sel_slot_level,
    sel_slot_pos,
    sel_slot_first,
    sel_slot_last,
    sel_slot_bank,
    sel_slot_desc,
    sel_slot_short,
    ctx_ld_valid,
    ctx_ld_bank,
    ctx_wb_valid,
    ctx_wb_beat,
    peak_wb_data,
    peak_retire_valid,
    peak_retire_bank,
    peak_slot_valid,
    peak_slot_level,
    peak_slot_pos,
    peak_slot_first,
    peak_slot_last,
    peak_slot_bank,
    peak_slot_desc,
    peak_slot_short,
    peak_cand_valid,
    peak_cand_level,
    peak_cand_offset,
    peak_cand_frac,
    peak_cand_tmpl,
    peak_cand_taus,
    peak_cand_tau8,
    peak_cnt_cand
);

  `include "mfb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic sel_slot_valid;
  input logic [MFB_LEVEL_W-1:0] sel_slot_level;
  input logic [MFB_POS_W-1:0] sel_slot_pos;
  input logic sel_slot_first;
  input logic sel_slot_last;
  input logic sel_slot_bank;
  input logic [MFB_DESC_W-1:0] sel_slot_desc;
  input logic sel_slot_short;
  input logic ctx_ld_valid;
  input logic ctx_ld_bank;
  input logic ctx_wb_valid;
  input logic [MFB_CTX_BEAT_W-1:0] ctx_wb_beat;
  input logic [MFB_CTX_DATA_W-1:0] peak_wb_data;
  input logic peak_retire_valid;
  input logic peak_retire_bank;
  input logic peak_slot_valid;
  input logic [MFB_LEVEL_W-1:0] peak_slot_level;
  input logic [MFB_POS_W-1:0] peak_slot_pos;
  input logic peak_slot_first;
  input logic peak_slot_last;
  input logic peak_slot_bank;
  input logic [MFB_DESC_W-1:0] peak_slot_desc;
  input logic peak_slot_short;
  input logic peak_cand_valid;
  input logic [MFB_LEVEL_W-1:0] peak_cand_level;
  input logic [MFB_OFFSET_W-1:0] peak_cand_offset;
  input logic [MFB_FRAC_W-1:0] peak_cand_frac;
  input logic [MFB_TMPL_W-1:0] peak_cand_tmpl;
  input logic [MFB_TAUS_W-1:0] peak_cand_taus;
  input logic [MFB_TAU8_W-1:0] peak_cand_tau8;
  input logic peak_cnt_cand;

  // Vertex values after the offset divide, then the refinement denominator in two stages, its divide
  // at two clocks a step and the output stage
  localparam int LATENCY = (2 + MFB_FRAC_W + 3) + (2 + 2 * (MFB_FRAC_W - 1)) + 1;
  localparam int PEAK_BEATS = MFB_LEVELS * MFB_CTX_PEAK_LEVEL_BEATS;
  localparam logic [MFB_OFFSET_W-1:0] OFFSET_BEFORE = '1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Verdict of the series whose slots are leaving
  logic [1:0] out_verdict_q;
  wire [1:0] out_verdict = peak_slot_first ? peak_slot_desc[MFB_DESC_VERDICT_LSB+:2] : out_verdict_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_verdict_q <= MFB_VERDICT_CONT;
    else if (peak_slot_valid && peak_slot_first) out_verdict_q <= out_verdict;
  end

  // Slots leave in order at a fixed latency
  a_latency :
  assert property (sel_slot_valid |-> ##LATENCY peak_slot_valid);

  a_no_spurious_slot :
  assert property (peak_slot_valid |-> $past(sel_slot_valid, LATENCY));

  a_side_band :
  assert property (peak_slot_valid |-> peak_slot_level == $past(
      sel_slot_level, LATENCY
  ) && peak_slot_pos == $past(
      sel_slot_pos, LATENCY
  ) && peak_slot_first == $past(
      sel_slot_first, LATENCY
  ) && peak_slot_last == $past(
      sel_slot_last, LATENCY
  ) && peak_slot_bank == $past(
      sel_slot_bank, LATENCY
  ) && peak_slot_short == $past(
      sel_slot_short, LATENCY
  ));

  a_descriptor :
  assert property (peak_slot_valid && peak_slot_first |-> peak_slot_desc == $past(
      sel_slot_desc, LATENCY
  ));

  // Each candidate leaves with the slot that confirmed it
  a_candidate_aligned :
  assert property (peak_cand_valid |-> peak_slot_valid && peak_slot_level == peak_cand_level &&
                   peak_cand_offset == {1'b0, peak_slot_pos} - 1'b1);

  a_count :
  assert property (peak_cnt_cand == peak_cand_valid);

  // A seed block confirms nothing, and a restarted level has no peak pending from before
  a_no_candidate_in_seed :
  assert property (peak_cand_valid |-> out_verdict != MFB_VERDICT_SEED);
  a_no_pending_across_restart :
  assert property (peak_cand_valid && peak_cand_offset == OFFSET_BEFORE |-> out_verdict == MFB_VERDICT_CONT);

  // Field ranges
  a_fraction_range :
  assert property (peak_cand_valid |-> $signed(
      peak_cand_frac
  ) >= -8 && $signed(
      peak_cand_frac
  ) <= 8);
  a_tau_state :
  assert property (peak_cand_valid |-> peak_cand_taus < MFB_TAU_STATES);
  a_tau_on_grid :
  assert property (peak_cand_valid && peak_cand_taus != MFB_TAU_INTERIOR |-> peak_cand_tau8[2:0] == '0);
  a_tau_unscattered :
  assert property (peak_cand_valid && peak_cand_taus == 0 |-> peak_cand_tau8 == '0);
  a_template_range :
  assert property (peak_cand_valid |-> peak_cand_tmpl < MFB_TEMPLATES);

  // Context banks
  a_load_bank_idle :
  assert property (ctx_ld_valid && sel_slot_valid |-> ctx_ld_bank != sel_slot_bank);
  // The bank retires as the series' last slot leaves, once its shadow records are written
  a_retire :
  assert property (peak_slot_valid && peak_slot_last |-> peak_retire_valid && peak_retire_bank == peak_slot_bank);
  a_retire_only_after_last :
  assert property (peak_retire_valid |-> peak_slot_valid && peak_slot_last);
  a_writeback_range :
  assert property (ctx_wb_valid && !(ctx_wb_beat >= MFB_CTX_PEAK_BEAT && ctx_wb_beat < MFB_CTX_PEAK_BEAT + PEAK_BEATS)
                   |=> peak_wb_data == '0);

  a_known :
  assert property (!$isunknown({peak_slot_valid, peak_cand_valid, peak_retire_valid}));

  c_confirmed_by_next_block :
  cover property (peak_cand_valid && peak_cand_offset == OFFSET_BEFORE);
  c_fraction_limit :
  cover property (peak_cand_valid && $signed(peak_cand_frac) == 8);
  c_tau_other_template :
  cover property (peak_cand_valid && peak_cand_taus != peak_cand_tmpl[MFB_TMPL_W-1:1]);

endmodule

// Filter bank checks: fixed latency, side band, retire, writeback and load rules
module mfb_fir_checker (
    clk,
    rst_n,
    regs_coef_rd_valid,
    fir_coef_rd_data,
    norm_slot_valid,
    norm_slot_level,
    norm_slot_pos,
    norm_slot_first,
    norm_slot_last,
    norm_slot_bank,
    norm_slot_desc,
    norm_slot_short,
    ctx_ld_valid,
    ctx_ld_bank,
    ctx_wb_valid,
    ctx_wb_beat,
    fir_wb_data,
    fir_retire_valid,
    fir_retire_bank,
    fir_slot_valid,
    fir_slot_level,
    fir_slot_pos,
    fir_slot_first,
    fir_slot_last,
    fir_slot_bank,
    fir_slot_desc,
    fir_slot_short
);

  `include "mfb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic regs_coef_rd_valid;
  input logic [MFB_COEF_W-1:0] fir_coef_rd_data;
  input logic norm_slot_valid;
  input logic [MFB_LEVEL_W-1:0] norm_slot_level;
  input logic [MFB_POS_W-1:0] norm_slot_pos;
  input logic norm_slot_first;
  input logic norm_slot_last;
  input logic norm_slot_bank;
  input logic [MFB_DESC_W-1:0] norm_slot_desc;
  input logic norm_slot_short;
  input logic ctx_ld_valid;
  input logic ctx_ld_bank;
  input logic ctx_wb_valid;
  input logic [MFB_CTX_BEAT_W-1:0] ctx_wb_beat;
  input logic [MFB_CTX_DATA_W-1:0] fir_wb_data;
  input logic fir_retire_valid;
  input logic fir_retire_bank;
  input logic fir_slot_valid;
  input logic [MFB_LEVEL_W-1:0] fir_slot_level;
  input logic [MFB_POS_W-1:0] fir_slot_pos;
  input logic fir_slot_first;
  input logic fir_slot_last;
  input logic fir_slot_bank;
  input logic [MFB_DESC_W-1:0] fir_slot_desc;
  input logic fir_slot_short;

  localparam int LATENCY = 5 + $clog2(MFB_TAPS);
  localparam int FIR_BEATS = MFB_LEVELS * MFB_CTX_FIR_LEVEL_BEATS;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Slots leave in order at a fixed latency
  property p_latency;
    norm_slot_valid |-> ##LATENCY fir_slot_valid;
  endproperty
  a_latency :
  assert property (p_latency);

  a_no_spurious_slot :
  assert property (fir_slot_valid |-> $past(norm_slot_valid, LATENCY));

  a_side_band :
  assert property (fir_slot_valid |-> fir_slot_level == $past(
      norm_slot_level, LATENCY
  ) && fir_slot_pos == $past(
      norm_slot_pos, LATENCY
  ) && fir_slot_first == $past(
      norm_slot_first, LATENCY
  ) && fir_slot_last == $past(
      norm_slot_last, LATENCY
  ) && fir_slot_bank == $past(
      norm_slot_bank, LATENCY
  ) && fir_slot_short == $past(
      norm_slot_short, LATENCY
  ));

  a_descriptor :
  assert property (fir_slot_valid && fir_slot_first |-> fir_slot_desc == $past(
      norm_slot_desc, LATENCY
  ));

  // A series starts with level 0 sample 0
  a_first_slot :
  assert property (norm_slot_valid && norm_slot_first |-> norm_slot_level == 0 && norm_slot_pos == 0);

  // The context manager never loads a bank that slots are using
  a_load_bank_idle :
  assert property (ctx_ld_valid && norm_slot_valid |-> ctx_ld_bank != norm_slot_bank);

  // One retire per series, one clock after its last slot
  a_retire :
  assert property (norm_slot_valid && norm_slot_last |=> fir_retire_valid && fir_retire_bank == $past(
      norm_slot_bank
  ));
  a_retire_only_after_last :
  assert property (fir_retire_valid |-> $past(norm_slot_valid && norm_slot_last));

  // Beats outside the filter's range read as zero
  a_writeback_range :
  assert property (ctx_wb_valid && !(ctx_wb_beat >= MFB_CTX_FIR_BEAT && ctx_wb_beat < MFB_CTX_FIR_BEAT + FIR_BEATS)
                   |=> fir_wb_data == '0);
  a_writeback_idle :
  assert property (!ctx_wb_valid |=> fir_wb_data == '0);

  // The window read data only changes on a read
  a_window_hold :
  assert property (!regs_coef_rd_valid |=> $stable(fir_coef_rd_data));

  a_known :
  assert property (!$isunknown({fir_slot_valid, fir_retire_valid}));

  c_gap_or_seed_start :
  cover property (norm_slot_valid && norm_slot_first &&
                  norm_slot_desc[MFB_DESC_VERDICT_LSB+:2] != MFB_VERDICT_CONT);
  c_back_to_back :
  cover property (norm_slot_valid && norm_slot_last ##1 norm_slot_valid && norm_slot_first);

endmodule

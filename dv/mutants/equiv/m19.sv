// Peak detector or its mutant, with the selector's rule on the winning template as an assumption
module `SHELL (
    clk,
    rst_n,
    regs_thr_bank0,
    regs_thr_bank1,
    sel_slot_valid,
    sel_slot_level,
    sel_slot_pos,
    sel_slot_first,
    sel_slot_last,
    sel_slot_bank,
    sel_slot_desc,
    sel_slot_short,
    sel_slot_y,
    sel_slot_gd,
    sel_slot_best,
    sel_slot_best_k,
    sel_slot_sat,
    ctx_ld_valid,
    ctx_ld_bank,
    ctx_ld_beat,
    ctx_ld_data,
    ctx_wb_valid,
    ctx_wb_bank,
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
    peak_cand_snr,
    peak_cand_gd,
    peak_cand_taus,
    peak_cand_tau8,
    peak_cand_sat,
    peak_cnt_cand
);
  `include "mfb_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [MFB_THR_W-1:0] regs_thr_bank0;
  input wire [MFB_THR_W-1:0] regs_thr_bank1;
  input wire sel_slot_valid;
  input wire [MFB_LEVEL_W-1:0] sel_slot_level;
  input wire [MFB_POS_W-1:0] sel_slot_pos;
  input wire sel_slot_first;
  input wire sel_slot_last;
  input wire sel_slot_bank;
  input wire [MFB_DESC_W-1:0] sel_slot_desc;
  input wire sel_slot_short;
  input wire [MFB_Y_W-1:0] sel_slot_y;
  input wire [MFB_GDV_W-1:0] sel_slot_gd;
  input wire [MFB_SNR_W-1:0] sel_slot_best;
  input wire [MFB_TMPL_W-1:0] sel_slot_best_k;
  input wire sel_slot_sat;
  input wire ctx_ld_valid;
  input wire ctx_ld_bank;
  input wire [MFB_CTX_BEAT_W-1:0] ctx_ld_beat;
  input wire [MFB_CTX_DATA_W-1:0] ctx_ld_data;
  input wire ctx_wb_valid;
  input wire ctx_wb_bank;
  input wire [MFB_CTX_BEAT_W-1:0] ctx_wb_beat;
  output wire [MFB_CTX_DATA_W-1:0] peak_wb_data;
  output wire peak_retire_valid;
  output wire peak_retire_bank;
  output wire peak_slot_valid;
  output wire [MFB_LEVEL_W-1:0] peak_slot_level;
  output wire [MFB_POS_W-1:0] peak_slot_pos;
  output wire peak_slot_first;
  output wire peak_slot_last;
  output wire peak_slot_bank;
  output wire [MFB_DESC_W-1:0] peak_slot_desc;
  output wire peak_slot_short;
  output wire peak_cand_valid;
  output wire [MFB_LEVEL_W-1:0] peak_cand_level;
  output wire [MFB_OFFSET_W-1:0] peak_cand_offset;
  output wire [MFB_FRAC_W-1:0] peak_cand_frac;
  output wire [MFB_TMPL_W-1:0] peak_cand_tmpl;
  output wire [MFB_SNR_W-1:0] peak_cand_snr;
  output wire [MFB_GD_W-1:0] peak_cand_gd;
  output wire [MFB_TAUS_W-1:0] peak_cand_taus;
  output wire [MFB_TAU8_W-1:0] peak_cand_tau8;
  output wire peak_cand_sat;
  output wire peak_cnt_cand;

  // The formal job mfb_sel_index proves this rule on the selector
  always @* if (sel_slot_valid) assume (sel_slot_best_k < MFB_TEMPLATES);

  `UNIT unit (.*);
endmodule

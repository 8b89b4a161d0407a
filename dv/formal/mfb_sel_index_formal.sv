// Proof harness for the selector: a valid slot's winning index always names one of the build's
// templates, which the peak detector's equivalence proof of mutant m19 assumes
module mfb_sel_index_formal (
    input logic clk,
    input logic rst_n,
    input logic fir_slot_valid,
    input logic [7:0] fir_slot_level,
    input logic [15:0] fir_slot_pos,
    input logic fir_slot_first,
    input logic fir_slot_last,
    input logic fir_slot_bank,
    input logic [127:0] fir_slot_desc,
    input logic fir_slot_short,
    input logic [255:0] fir_slot_y,
    input logic [127:0] fir_slot_gd,
    input logic fir_slot_sat
);
  `include "mfb_defs.vh"

  logic sel_slot_valid;
  logic [MFB_TMPL_W-1:0] sel_slot_best_k;

  mfb_sel dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .fir_slot_valid (fir_slot_valid),
      .fir_slot_level (fir_slot_level[MFB_LEVEL_W-1:0]),
      .fir_slot_pos   (fir_slot_pos[MFB_POS_W-1:0]),
      .fir_slot_first (fir_slot_first),
      .fir_slot_last  (fir_slot_last),
      .fir_slot_bank  (fir_slot_bank),
      .fir_slot_desc  (fir_slot_desc[MFB_DESC_W-1:0]),
      .fir_slot_short (fir_slot_short),
      .fir_slot_y     (fir_slot_y[MFB_Y_W-1:0]),
      .fir_slot_gd    (fir_slot_gd[MFB_GDV_W-1:0]),
      .fir_slot_sat   (fir_slot_sat),
      .sel_slot_valid (sel_slot_valid),
      .sel_slot_level (),
      .sel_slot_pos   (),
      .sel_slot_first (),
      .sel_slot_last  (),
      .sel_slot_bank  (),
      .sel_slot_desc  (),
      .sel_slot_short (),
      .sel_slot_y     (),
      .sel_slot_gd    (),
      .sel_slot_sat   (),
      .sel_slot_best  (),
      .sel_slot_best_k(sel_slot_best_k)
  );

  // Reset in the first cycle
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  always_comb if (!first && rst_n && sel_slot_valid) assert (sel_slot_best_k < MFB_TEMPLATES);
endmodule

// Template selector checks: fixed latency, and the winner is the lowest index of the maximum
module mfb_sel_checker (
    clk,
    rst_n,
    fir_slot_valid,
    fir_slot_level,
    fir_slot_pos,
    fir_slot_first,
    fir_slot_last,
    fir_slot_bank,
    fir_slot_desc,
    fir_slot_y,
    fir_slot_gd,
    sel_slot_valid,
    sel_slot_level,
    sel_slot_pos,
    sel_slot_first,
    sel_slot_last,
    sel_slot_bank,
    sel_slot_desc,
    sel_slot_y,
    sel_slot_gd,
    sel_slot_best,
    sel_slot_best_k
);

  `include "mfb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic fir_slot_valid;
  input logic [MFB_LEVEL_W-1:0] fir_slot_level;
  input logic [MFB_POS_W-1:0] fir_slot_pos;
  input logic fir_slot_first;
  input logic fir_slot_last;
  input logic fir_slot_bank;
  input logic [MFB_DESC_W-1:0] fir_slot_desc;
  input logic [MFB_Y_W-1:0] fir_slot_y;
  input logic [MFB_GDV_W-1:0] fir_slot_gd;
  input logic sel_slot_valid;
  input logic [MFB_LEVEL_W-1:0] sel_slot_level;
  input logic [MFB_POS_W-1:0] sel_slot_pos;
  input logic sel_slot_first;
  input logic sel_slot_last;
  input logic sel_slot_bank;
  input logic [MFB_DESC_W-1:0] sel_slot_desc;
  input logic [MFB_Y_W-1:0] sel_slot_y;
  input logic [MFB_GDV_W-1:0] sel_slot_gd;
  input logic [MFB_SNR_W-1:0] sel_slot_best;
  input logic [MFB_TMPL_W-1:0] sel_slot_best_k;

  localparam int LATENCY = $clog2(MFB_TEMPLATES);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic best_is_argmax(input logic [MFB_Y_W-1:0] y,
                                          input logic [MFB_SNR_W-1:0] best,
                                          input logic [MFB_TMPL_W-1:0] best_k);
    logic ok;
    ok = best_k < MFB_TEMPLATES && y[best_k*MFB_SNR_W+:MFB_SNR_W] == best;
    for (int k = 0; k < MFB_TEMPLATES; k++) begin
      if ($signed(y[k*MFB_SNR_W+:MFB_SNR_W]) > $signed(best)) ok = 1'b0;
      if (k < best_k && y[k*MFB_SNR_W+:MFB_SNR_W] == best) ok = 1'b0;
    end
    return ok;
  endfunction

  a_latency :
  assert property (fir_slot_valid |-> ##LATENCY sel_slot_valid);

  a_no_spurious_slot :
  assert property (sel_slot_valid |-> $past(fir_slot_valid, LATENCY));

  a_pass_through :
  assert property (sel_slot_valid |-> sel_slot_y == $past(
      fir_slot_y, LATENCY
  ) && sel_slot_gd == $past(
      fir_slot_gd, LATENCY
  ) && sel_slot_level == $past(
      fir_slot_level, LATENCY
  ) && sel_slot_pos == $past(
      fir_slot_pos, LATENCY
  ) && sel_slot_first == $past(
      fir_slot_first, LATENCY
  ) && sel_slot_last == $past(
      fir_slot_last, LATENCY
  ) && sel_slot_bank == $past(
      fir_slot_bank, LATENCY
  ));

  a_descriptor :
  assert property (sel_slot_valid && sel_slot_first |-> sel_slot_desc == $past(
      fir_slot_desc, LATENCY
  ));

  a_argmax :
  assert property (sel_slot_valid |-> best_is_argmax(sel_slot_y, sel_slot_best, sel_slot_best_k));

  function automatic logic tie_above(input logic [MFB_Y_W-1:0] y, input logic [MFB_SNR_W-1:0] best,
                                     input logic [MFB_TMPL_W-1:0] best_k);
    logic tie;
    tie = 1'b0;
    for (int k = 0; k < MFB_TEMPLATES; k++) begin
      if (k > best_k && y[k*MFB_SNR_W+:MFB_SNR_W] == best) tie = 1'b1;
    end
    return tie;
  endfunction

  c_tie :
  cover property (sel_slot_valid && tie_above(sel_slot_y, sel_slot_best, sel_slot_best_k));

endmodule

// Reciprocal divider checks: a start only into an idle divider, a done only at the end of a division
module mfb_norm_div_checker (
    input logic clk,
    input logic rst_n,
    input logic div_start,
    input logic div_busy,
    input logic div_done
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The divider drops a start that finds it busy, so the normalizer must never send one
  a_start_idle :
  assert property (div_start |-> !div_busy)
  else $error("reciprocal divider started while busy");

  a_done_after_busy :
  assert property (div_done |-> $past(div_busy))
  else $error("reciprocal divider done without a division running");

endmodule

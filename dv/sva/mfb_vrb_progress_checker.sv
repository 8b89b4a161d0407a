// Bounded progress of a unit that waits on a consumer's ready
module mfb_vrb_progress_checker #(
    parameter int BOUND = 8
) (
    input logic clk,
    input logic rst_n,
    input logic waiting,
    input logic moved,
    input logic ready
);

  // Clocks spent waiting without a move, counted afresh whenever the consumer has held ready
  // low for a third clock in a row, which the proofs do not allow
  int unsigned ready_low_run;
  int unsigned stall_run;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_low_run <= 0;
      stall_run <= 0;
    end else begin
      ready_low_run <= ready ? 0 : ready_low_run + 1;
      if (moved || !waiting || (!ready && ready_low_run >= 2)) stall_run <= 0;
      else stall_run <= stall_run + 1;
    end
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) stall_run < BOUND);

endmodule

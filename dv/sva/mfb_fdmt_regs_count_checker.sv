// FDMT counter checks: each counter read back equals its own count of events, saturated and cleared
module mfb_fdmt_regs_count_checker #(
    parameter STEP_W = 2
) (
    clk,
    rst_n,
    count_clear,
    count_step,
    count_index,
    count_value
);

  `include "mfb_fdmt_defs.vh"

  localparam COUNTER_W = 32;

  input logic clk;
  input logic rst_n;
  input logic count_clear;
  input logic [FDMT_COUNTERS*STEP_W-1:0] count_step;
  input logic [4:0] count_index;
  input logic [COUNTER_W-1:0] count_value;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Counts kept here from the same events
  logic [COUNTER_W-1:0] expected[FDMT_COUNTERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int number = 0; number < FDMT_COUNTERS; number++) expected[number] <= '0;
    end else begin
      for (int number = 0; number < FDMT_COUNTERS; number++) begin
        logic [COUNTER_W:0] sum;
        sum = {1'b0, expected[number]} + (COUNTER_W + 1)'(count_step[number*STEP_W+:STEP_W]);
        if (count_clear) expected[number] <= '0;
        else if (sum[COUNTER_W]) expected[number] <= '1;
        else expected[number] <= sum[COUNTER_W-1:0];
      end
    end
  end

  assert property (count_index < FDMT_COUNTERS |-> count_value == expected[count_index])
  else $error("counter %0d reads %0d, expected %0d", count_index, count_value, expected[count_index]);

  assert property (count_index >= FDMT_COUNTERS |-> count_value == '0)
  else $error("read port past the counters gives %0d", count_value);

endmodule

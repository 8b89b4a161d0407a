// Saturating event counters of the FDMT front end with a common clear and a read port
module mfb_fdmt_regs_count #(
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
  localparam INDEX_W = 5;

  input wire clk;
  input wire rst_n;
  input wire count_clear;
  input wire [FDMT_COUNTERS*STEP_W-1:0] count_step;
  input wire [INDEX_W-1:0] count_index;
  output reg [COUNTER_W-1:0] count_value;

  reg [COUNTER_W-1:0] counter[0:FDMT_COUNTERS-1];

  genvar count_number;
  generate
    for (
        count_number = 0; count_number < FDMT_COUNTERS; count_number = count_number + 1
    ) begin : g_counter
      wire [COUNTER_W:0] sum = {1'b0, counter[count_number]} +
          {{(COUNTER_W + 1 - STEP_W) {1'b0}}, count_step[count_number*STEP_W+:STEP_W]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          counter[count_number] <= {COUNTER_W{1'b0}};
        end else if (count_clear) begin
          counter[count_number] <= {COUNTER_W{1'b0}};
        end else if (sum[COUNTER_W]) begin
          counter[count_number] <= {COUNTER_W{1'b1}};
        end else begin
          counter[count_number] <= sum[COUNTER_W-1:0];
        end
      end
    end
  endgenerate

  // Read port, zero past the last counter
  integer count_read;

  always @* begin
    count_value = {COUNTER_W{1'b0}};
    for (count_read = 0; count_read < FDMT_COUNTERS; count_read = count_read + 1) begin
      if (count_index == count_read[INDEX_W-1:0]) begin
        count_value = counter[count_read];
      end
    end
  end

endmodule

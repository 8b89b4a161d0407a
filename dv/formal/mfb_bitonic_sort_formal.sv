// Proof harness for the bitonic sorter over all 0-1 inputs
module mfb_bitonic_sort_formal #(
    parameter int COUNT = 16
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_valid,
    input logic [COUNT*2-1:0]   in_data
);

  localparam int KEY_WIDTH = 1;
  localparam int TAG_WIDTH = 1;
  localparam int KEY_SIGNED = 0;
  localparam int LATENCY = $clog2(COUNT) * ($clog2(COUNT) + 1) / 2;

  `include "mfb_sort_props.svh"

  logic                      out_valid;
  logic [PROP_SET_WIDTH-1:0] out_data;
  logic [LATENCY*PROP_SET_WIDTH-1:0] history_data;
  logic [LATENCY-1:0]        history_valid;

  mfb_bitonic_sort #(
      .COUNT    (COUNT),
      .KEY_WIDTH(KEY_WIDTH),
      .TAG_WIDTH(TAG_WIDTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .sort_in_valid (in_valid),
      .sort_in_data  (in_data),
      .sort_out_valid(out_valid),
      .sort_out_data (out_data)
  );

  // Inputs as they entered
  always_ff @(posedge clk) begin
    history_data <= {history_data[(LATENCY-1)*PROP_SET_WIDTH-1:0], in_data};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) history_valid <= '0;
    else history_valid <= {history_valid[LATENCY-2:0], in_valid};
  end

  // A set enters no earlier than the clock in which the set before it leaves
  always_comb begin
    if (in_valid) assume (history_valid[LATENCY-2:0] == '0);
  end

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Tags equal their keys, so a tag that parts from its key changes the sums
  always_comb begin
    for (int index = 0; index < COUNT; index++) begin
      assume (in_data[2*index] == in_data[2*index+1]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (out_valid == history_valid[LATENCY-1]);
      if (out_valid) begin
        assert (prop_descending(out_data));
        assert (prop_conserved(history_data[(LATENCY-1)*PROP_SET_WIDTH+:PROP_SET_WIDTH], out_data));
      end
    end
  end

endmodule

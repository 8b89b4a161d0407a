// Proof harness for the restoring divider, one step a clock and two: every quotient is the floor
// of the scaled ratio
module mfb_peak_div_formal (
    input logic       clk,
    input logic [7:0] num,
    input logic [7:0] den
);

  localparam int WIDTH = 8;
  localparam int STEPS = 5;

  for (genvar split = 0; split < 2; split++) begin : g_split
    localparam int LATENCY = (split + 1) * STEPS;

    logic [STEPS-1:0] quot;
    logic [LATENCY*WIDTH-1:0] history_num;
    logic [LATENCY*WIDTH-1:0] history_den;
    logic [LATENCY:0] filled = '0;

    mfb_peak_div #(
        .WIDTH(WIDTH),
        .STEPS(STEPS),
        .SPLIT(split)
    ) dut (
        .clk     (clk),
        .div_num (num),
        .div_den (den),
        .div_quot(quot)
    );

    // Operands as they entered
    always_ff @(posedge clk) begin
      history_num <= {history_num[(LATENCY-1)*WIDTH-1:0], num};
      history_den <= {history_den[(LATENCY-1)*WIDTH-1:0], den};
      filled <= {filled[LATENCY-1:0], 1'b1};
    end

    wire [WIDTH-1:0] old_num = history_num[(LATENCY-1)*WIDTH+:WIDTH];
    wire [WIDTH-1:0] old_den = history_den[(LATENCY-1)*WIDTH+:WIDTH];
    wire [WIDTH+STEPS:0] scaled = {old_num, {STEPS{1'b0}}};
    wire [WIDTH+STEPS:0] low = quot * old_den;
    wire [WIDTH+STEPS:0] high = (quot + 1) * old_den;
    wire checked = filled[LATENCY-1] && old_den != 0 && old_num < old_den;

    // q * den <= num * 2^STEPS < (q + 1) * den
    always_ff @(posedge clk) begin
      if (checked) begin
        assert (low <= scaled);
        assert (scaled < high);
      end
    end
  end

endmodule

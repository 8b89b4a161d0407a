// Restoring divider check: each quotient is the floor of the scaled ratio of its operands
module mfb_peak_div_checker #(
    parameter int WIDTH = 24,
    parameter int STEPS = 5,
    parameter int SPLIT = 0
) (
    input logic             clk,
    input logic [WIDTH-1:0] div_num,
    input logic [WIDTH-1:0] div_den,
    input logic [STEPS-1:0] div_quot
);

  default clocking cb @(posedge clk);
  endclocking

  function automatic logic quotient_ok(input logic [WIDTH-1:0] num, input logic [WIDTH-1:0] den,
                                       input logic [STEPS-1:0] quot);
    logic [WIDTH+STEPS:0] scaled;
    scaled = {num, {STEPS{1'b0}}};
    return quot * den <= scaled && scaled < (quot + 1) * den;
  endfunction

  localparam int LATENCY = SPLIT != 0 ? 2 * STEPS : STEPS;

  // The divider has no reset, so the check waits until its pipeline has been filled once
  logic [LATENCY:0] filled = '0;

  always_ff @(posedge clk) filled <= {filled[LATENCY-1:0], 1'b1};

  wire [WIDTH-1:0] old_num = $past(div_num, LATENCY);
  wire [WIDTH-1:0] old_den = $past(div_den, LATENCY);

  // Operands at or above the divisor are outside the divider's range
  a_floor :
  assert property (filled[LATENCY] && old_den != 0 && old_num < old_den |-> quotient_ok(
      old_num, old_den, div_quot
  ));

  c_top_quotient :
  cover property (filled[LATENCY] && old_den != 0 && div_quot == {1'b1, {(STEPS - 1) {1'b0}}});

endmodule

// Restoring divider check: each quotient is the floor of the scaled ratio of its operands
module mfb_peak_div_checker #(
    parameter int WIDTH = 24,
    parameter int STEPS = 5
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

  // Operands at or above the divisor are outside the divider's range
  a_floor :
  assert property ($past(
      div_den, STEPS
  ) != 0 && $past(
      div_num, STEPS
  ) < $past(
      div_den, STEPS
  ) |-> quotient_ok(
      $past(div_num, STEPS), $past(div_den, STEPS), div_quot
  ));

  c_top_quotient :
  cover property ($past(div_den, STEPS) != 0 && div_quot == {1'b1, {(STEPS - 1) {1'b0}}});

endmodule

// Pipelined restoring divider for a quotient below one, one quotient bit per stage
module mfb_peak_div #(
    parameter WIDTH = 24,
    parameter STEPS = 5
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] div_num,
    input  wire [WIDTH-1:0] div_den,
    output wire [STEPS-1:0] div_quot
);

  // The dividend must be below the divisor, so every remainder fits in WIDTH bits.
  // Stage s holds the remainder, the divisor and the quotient bits found so far, MSB first.
  wire [STEPS*WIDTH-1:0] div_remainder;
  wire [STEPS*WIDTH-1:0] div_divisor;
  wire [(STEPS+1)*STEPS-1:0] div_quotient;

  assign div_remainder[0+:WIDTH] = div_num;
  assign div_divisor[0+:WIDTH]   = div_den;
  assign div_quotient[0+:STEPS]  = {STEPS{1'b0}};

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      wire [WIDTH-1:0] remainder = div_remainder[step*WIDTH+:WIDTH];
      wire [WIDTH-1:0] divisor = div_divisor[step*WIDTH+:WIDTH];
      wire [STEPS-1:0] quotient = div_quotient[step*STEPS+:STEPS];
      wire [  WIDTH:0] doubled = {remainder, 1'b0};
      wire [  WIDTH:0] trial = doubled - {1'b0, divisor};
      wire             fits = !trial[WIDTH];
      wire [STEPS-1:0] quotient_bit = {{(STEPS - 1) {1'b0}}, fits} << (STEPS - 1 - step);
      reg  [STEPS-1:0] quotient_q;

      always @(posedge clk) begin
        quotient_q <= quotient | quotient_bit;
      end

      assign div_quotient[(step+1)*STEPS+:STEPS] = quotient_q;

      // The last step keeps only its quotient
      if (step < STEPS - 1) begin : g_carry
        reg [WIDTH-1:0] remainder_q;
        reg [WIDTH-1:0] divisor_q;

        always @(posedge clk) begin
          remainder_q <= fits ? trial[WIDTH-1:0] : doubled[WIDTH-1:0];
          divisor_q   <= divisor;
        end

        assign div_remainder[(step+1)*WIDTH+:WIDTH] = remainder_q;
        assign div_divisor[(step+1)*WIDTH+:WIDTH]   = divisor_q;
      end
    end
  endgenerate

  assign div_quot = div_quotient[STEPS*STEPS+:STEPS];

endmodule

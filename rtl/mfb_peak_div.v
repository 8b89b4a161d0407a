// Pipelined restoring divider for a quotient below one, one quotient bit per step
//
// A step takes one clock, or two with SPLIT set, in which case the lower half of its trial
// subtract is registered before the upper half and the remainder pick. We split the wide tau
// refinement divider this way, because its full borrow chain and the pick left too little margin.
module mfb_peak_div #(
    parameter WIDTH = 24,
    parameter STEPS = 5,
    parameter SPLIT = 0
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] div_num,
    input  wire [WIDTH-1:0] div_den,
    output wire [STEPS-1:0] div_quot
);

  localparam LOW_W = WIDTH / 2;
  localparam HIGH_W = WIDTH - LOW_W;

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
      wire [  LOW_W:0] low_diff = {1'b0, doubled[LOW_W-1:0]} - {1'b0, divisor[LOW_W-1:0]};

      // Operands of the upper half. The last step needs only the sign of its trial, so it leaves
      // the lower bits of these open.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  WIDTH:0] late_doubled;
      wire [WIDTH-1:0] late_divisor;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [STEPS-1:0] late_quotient;
      wire [  LOW_W:0] late_low_diff;

      if (SPLIT != 0) begin : g_split
        reg [  WIDTH:0] doubled_q;
        reg [WIDTH-1:0] divisor_q;
        reg [STEPS-1:0] quotient_q;
        reg [  LOW_W:0] low_diff_q;

        always @(posedge clk) begin
          doubled_q  <= doubled;
          divisor_q  <= divisor;
          quotient_q <= quotient;
          low_diff_q <= low_diff;
        end

        assign late_doubled  = doubled_q;
        assign late_divisor  = divisor_q;
        assign late_quotient = quotient_q;
        assign late_low_diff = low_diff_q;
      end else begin : g_whole
        assign late_doubled  = doubled;
        assign late_divisor  = divisor;
        assign late_quotient = quotient;
        assign late_low_diff = low_diff;
      end

      // Upper half with the lower half's borrow, then the pick
      wire [   HIGH_W:0] high_diff = late_doubled[WIDTH:LOW_W] -
          {1'b0, late_divisor[WIDTH-1:LOW_W]} - {{HIGH_W{1'b0}}, late_low_diff[LOW_W]};
      wire fits = !high_diff[HIGH_W];
      wire [STEPS-1:0] quotient_bit = {{(STEPS - 1) {1'b0}}, fits} << (STEPS - 1 - step);
      reg [STEPS-1:0] quotient_q;

      always @(posedge clk) begin
        quotient_q <= late_quotient | quotient_bit;
      end

      assign div_quotient[(step+1)*STEPS+:STEPS] = quotient_q;

      // The last step keeps only its quotient
      if (step < STEPS - 1) begin : g_carry
        wire [WIDTH-1:0] trial = {high_diff[HIGH_W-1:0], late_low_diff[LOW_W-1:0]};
        reg  [WIDTH-1:0] remainder_q;
        reg  [WIDTH-1:0] divisor_q;

        always @(posedge clk) begin
          remainder_q <= fits ? trial : late_doubled[WIDTH-1:0];
          divisor_q   <= late_divisor;
        end

        assign div_remainder[(step+1)*WIDTH+:WIDTH] = remainder_q;
        assign div_divisor[(step+1)*WIDTH+:WIDTH]   = divisor_q;
      end
    end
  endgenerate

  assign div_quot = div_quotient[STEPS*STEPS+:STEPS];

endmodule

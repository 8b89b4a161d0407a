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
  // Stage s holds {remainder, divisor, quotient bits so far}.
  localparam STAGE_W = 2 * WIDTH + STEPS;

  wire [(STEPS+1)*STAGE_W-1:0] div_stage;

  assign div_stage[0+:STAGE_W] = {div_num, div_den, {STEPS{1'b0}}};

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      wire [  WIDTH-1:0] remainder = div_stage[step*STAGE_W+STEPS+WIDTH+:WIDTH];
      wire [  WIDTH-1:0] divisor = div_stage[step*STAGE_W+STEPS+:WIDTH];
      wire [  STEPS-1:0] quotient = div_stage[step*STAGE_W+:STEPS];
      wire [    WIDTH:0] doubled = {remainder, 1'b0};
      wire [    WIDTH:0] trial = doubled - {1'b0, divisor};
      wire               fits = !trial[WIDTH];
      reg  [STAGE_W-1:0] stage_q;

      always @(posedge clk) begin
        stage_q <= {
          fits ? trial[WIDTH-1:0] : doubled[WIDTH-1:0], divisor, quotient[STEPS-2:0], fits
        };
      end

      assign div_stage[(step+1)*STAGE_W+:STAGE_W] = stage_q;
    end
  endgenerate

  assign div_quot = div_stage[STEPS*STAGE_W+:STEPS];

endmodule

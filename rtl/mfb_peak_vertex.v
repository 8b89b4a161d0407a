// Vertex value of one template around a peak
//
// The template's own outputs at n - 1, n and n + 1 are fitted like the time fraction, with the
// vertex offset d clamped to one level sample either side, and the parabola is evaluated at d.
// The value is 512 times the output there, exact in MFB_VERTEX_W bits, nine clocks after the
// outputs. With d of the sign of c - a, the terms are 512 b + 16 |d| |c - a| - d^2 (2b - a - c).
module mfb_peak_vertex (
    clk,
    vertex_before_s1,
    vertex_centre_s1,
    vertex_after_s1,
    vertex_value_s10
);

  `include "mfb_defs.vh"

  localparam DIV_W = MFB_SNR_W + 4;
  localparam STEPS = MFB_FRAC_W;
  localparam MAG_W = MFB_SNR_W + 1;
  localparam HALF_W = DIV_W - 1;
  localparam OFFSET_W = MFB_FRAC_W;
  localparam SQUARE_W = 2 * OFFSET_W - 1;
  localparam MAG_LOW_W = 11;
  localparam SLOPE_LOW_W = MAG_LOW_W + OFFSET_W;
  localparam SLOPE_HIGH_W = MAG_W - MAG_LOW_W + OFFSET_W;
  localparam HALF_LOW_W = 12;
  localparam BEND_LOW_W = SQUARE_W + HALF_LOW_W;
  localparam BEND_HIGH_W = SQUARE_W + HALF_W - HALF_LOW_W;
  localparam WAIT_STAGES = STEPS;
  localparam WAIT_W = 2 + MFB_SNR_W + MAG_W + HALF_W;
  localparam [OFFSET_W-1:0] OFFSET_MAX = 1 << (OFFSET_W - 1);

  input wire clk;
  input wire [MFB_SNR_W-1:0] vertex_before_s1;
  input wire [MFB_SNR_W-1:0] vertex_centre_s1;
  input wire [MFB_SNR_W-1:0] vertex_after_s1;
  output reg signed [MFB_VERTEX_W-1:0] vertex_value_s10;

  // Magnitude of c - a and the denominator 2 (2b - a - c)
  wire signed [MAG_W-1:0] before_wide = {vertex_before_s1[MFB_SNR_W-1], vertex_before_s1};
  wire signed [MAG_W-1:0] after_wide = {vertex_after_s1[MFB_SNR_W-1], vertex_after_s1};
  wire signed [MAG_W-1:0] rise = after_wide - before_wide;
  wire signed [MAG_W-1:0] fall = before_wide - after_wide;
  wire signed [MAG_W-1:0] ends = after_wide + before_wide;
  wire signed [DIV_W-1:0] centre_four = {
    {(DIV_W - MFB_SNR_W - 2) {vertex_centre_s1[MFB_SNR_W-1]}}, vertex_centre_s1, 2'b00
  };
  wire signed [DIV_W-1:0] ends_two = {{(DIV_W - MAG_W - 1) {ends[MAG_W-1]}}, ends, 1'b0};
  wire signed [DIV_W-1:0] den_wide = centre_four - ends_two;

  reg [DIV_W-1:0] mag_s2;
  reg signed [DIV_W-1:0] den_s2;
  reg signed [MFB_SNR_W-1:0] centre_s2;

  always @(posedge clk) begin
    mag_s2 <= {{(DIV_W - MAG_W) {1'b0}}, rise[MAG_W-1] ? fall : rise};
    den_s2 <= den_wide;
    centre_s2 <= vertex_centre_s1;
  end

  // Offset divide, q = floor(32 |c - a| / den)
  wire [STEPS-1:0] quot_s7;

  mfb_peak_div #(
      .WIDTH(DIV_W),
      .STEPS(STEPS)
  ) u_div (
      .clk     (clk),
      .div_num (mag_s2),
      .div_den (den_s2),
      .div_quot(quot_s7)
  );

  // A flat or falling curvature gives no offset, and a ratio of one or more saturates it
  wire flat_s2 = den_s2 <= 0;
  wire full_s2 = mag_s2 >= $unsigned(den_s2);
  reg [WAIT_STAGES*WAIT_W-1:0] vertex_wait_pipe;

  always @(posedge clk) begin
    vertex_wait_pipe <= {
      vertex_wait_pipe[(WAIT_STAGES-1)*WAIT_W-1:0],
      flat_s2,
      full_s2,
      centre_s2,
      mag_s2[MAG_W-1:0],
      den_s2[DIV_W-1:1]
    };
  end

  wire [WAIT_W-1:0] wait_s7 = vertex_wait_pipe[(WAIT_STAGES-1)*WAIT_W+:WAIT_W];
  wire flat_s7 = wait_s7[WAIT_W-1];
  wire full_s7 = wait_s7[WAIT_W-2];
  wire signed [MFB_SNR_W-1:0] centre_s7 = wait_s7[MAG_W+HALF_W+:MFB_SNR_W];
  wire [MAG_W-1:0] mag_s7 = wait_s7[HALF_W+:MAG_W];
  wire signed [HALF_W-1:0] half_s7 = wait_s7[HALF_W-1:0];

  // Offset and its square
  wire [OFFSET_W-1:0] offset_round_s7 = {1'b0, quot_s7[STEPS-1:1]} + {{(OFFSET_W - 1) {1'b0}}, quot_s7[0]};
  wire [OFFSET_W-1:0] offset_open_s7 = full_s7 ? OFFSET_MAX : offset_round_s7;
  wire [OFFSET_W-1:0] offset_s7 = flat_s7 ? {OFFSET_W{1'b0}} : offset_open_s7;
  wire [SQUARE_W-1:0] offset_wide_s7 = {{(SQUARE_W - OFFSET_W) {1'b0}}, offset_s7};

  reg [OFFSET_W-1:0] offset_s8;
  reg [SQUARE_W-1:0] square_s8;
  reg signed [MFB_SNR_W-1:0] centre_s8;
  reg [MAG_W-1:0] mag_s8;
  reg signed [HALF_W-1:0] half_s8;

  always @(posedge clk) begin
    offset_s8 <= offset_s7;
    square_s8 <= offset_wide_s7 * offset_wide_s7;
    centre_s8 <= centre_s7;
    mag_s8 <= mag_s7;
    half_s8 <= half_s7;
  end

  // Products. Both are split into partial products of the lower and upper bits of their wide
  // operand, and the sum takes each part on its own, because one 9 by 23 bit multiply for the
  // bend missed the clock.
  reg [SLOPE_LOW_W-1:0] slope_low_s9;
  reg [SLOPE_HIGH_W-1:0] slope_high_s9;
  reg [BEND_LOW_W-1:0] bend_low_s9;
  reg signed [BEND_HIGH_W-1:0] bend_high_s9;
  reg signed [MFB_SNR_W-1:0] centre_s9;

  wire signed [SQUARE_W:0] square_signed_s8 = {1'b0, square_s8};
  wire signed [HALF_LOW_W:0] half_low_s8 = {1'b0, half_s8[HALF_LOW_W-1:0]};
  wire signed [HALF_W-HALF_LOW_W-1:0] half_high_s8 = half_s8[HALF_W-1:HALF_LOW_W];

  always @(posedge clk) begin
    slope_low_s9 <= {{OFFSET_W{1'b0}}, mag_s8[MAG_LOW_W-1:0]} * {{MAG_LOW_W{1'b0}}, offset_s8};
    slope_high_s9 <= {{OFFSET_W{1'b0}}, mag_s8[MAG_W-1:MAG_LOW_W]} *
        {{(MAG_W - MAG_LOW_W) {1'b0}}, offset_s8};
    bend_low_s9 <= square_signed_s8 * half_low_s8;
    bend_high_s9 <= square_signed_s8 * half_high_s8;
    centre_s9 <= centre_s8;
  end

  // Sum
  wire signed [MFB_VERTEX_W-1:0] centre_term_s9 = {
    {(MFB_VERTEX_W - MFB_SNR_W - 9) {centre_s9[MFB_SNR_W-1]}}, centre_s9, 9'd0
  };
  wire signed [MFB_VERTEX_W-1:0] slope_low_term_s9 = {
    {(MFB_VERTEX_W - SLOPE_LOW_W - 4) {1'b0}}, slope_low_s9, 4'd0
  };
  wire signed [MFB_VERTEX_W-1:0] slope_high_term_s9 = {
    {(MFB_VERTEX_W - SLOPE_HIGH_W - MAG_LOW_W - 4) {1'b0}}, slope_high_s9, {(MAG_LOW_W + 4) {1'b0}}
  };
  wire signed [MFB_VERTEX_W-1:0] bend_low_term_s9 = {
    {(MFB_VERTEX_W - BEND_LOW_W) {1'b0}}, bend_low_s9
  };
  wire signed [MFB_VERTEX_W-1:0] bend_high_wide_s9 = {
    {(MFB_VERTEX_W - BEND_HIGH_W) {bend_high_s9[BEND_HIGH_W-1]}}, bend_high_s9
  };
  wire signed [MFB_VERTEX_W-1:0] bend_high_term_s9 = bend_high_wide_s9 <<< HALF_LOW_W;

  always @(posedge clk) begin
    vertex_value_s10 <= centre_term_s9 + slope_low_term_s9 + slope_high_term_s9 - bend_low_term_s9 -
        bend_high_term_s9;
  end

endmodule

// Read rule compares of one frame against its beam's frame state, two clocks from inputs to
// results. Frame numbers are compared in two halves, so that no stage carries a full-width
// subtraction.
module mfb_vrb_rd_rule (
    clk,
    rule_frame,
    rule_newest,
    rule_start,
    rule_landed,
    rule_landed_valid,
    rule_live,
    rule_mask,
    rule_expired,
    rule_landed_ok
);

  `include "mfb_vrb_defs.vh"

  localparam LO_W = VRB_FRAME_W / 2;
  localparam HI_W = VRB_FRAME_W - LO_W;

  input wire clk;
  input wire [VRB_FRAME_W-1:0] rule_frame;
  input wire [VRB_FRAME_W-1:0] rule_newest;
  input wire [VRB_FRAME_W-1:0] rule_start;
  input wire [VRB_FRAME_W-1:0] rule_landed;
  input wire rule_landed_valid;
  input wire rule_live;
  input wire [VRB_FRAME_W-1:0] rule_mask;
  output reg rule_expired;
  output reg rule_landed_ok;

  wire [LO_W-1:0] frame_lo = rule_frame[LO_W-1:0];
  wire [HI_W-1:0] frame_hi = rule_frame[VRB_FRAME_W-1:LO_W];
  wire [LO_W-1:0] newest_lo = rule_newest[LO_W-1:0];
  wire [HI_W-1:0] newest_hi = rule_newest[VRB_FRAME_W-1:LO_W];
  wire [LO_W-1:0] start_lo = rule_start[LO_W-1:0];
  wire [HI_W-1:0] start_hi = rule_start[VRB_FRAME_W-1:LO_W];
  wire [LO_W-1:0] landed_lo = rule_landed[LO_W-1:0];
  wire [HI_W-1:0] landed_hi = rule_landed[VRB_FRAME_W-1:LO_W];

  // Half compares and the age N - k, with the high half formed for both borrows
  reg below_hi_s1;
  reg start_hi_eq_s1;
  reg below_lo_s1;
  reg landed_hi_above_s1;
  reg landed_hi_eq_s1;
  reg landed_lo_ok_s1;
  reg [LO_W-1:0] age_lo_s1;
  reg age_borrow_s1;
  reg [HI_W-1:0] age_hi_s1;
  reg age_hi_borrow_s1;
  reg [HI_W-1:0] age_hi_less_s1;
  reg age_hi_less_borrow_s1;
  reg [VRB_FRAME_W-1:0] mask_s1;
  reg live_s1;
  reg landed_valid_s1;

  always @(posedge clk) begin
    below_hi_s1 <= frame_hi < start_hi;
    start_hi_eq_s1 <= frame_hi == start_hi;
    below_lo_s1 <= frame_lo < start_lo;
    landed_hi_above_s1 <= frame_hi < landed_hi;
    landed_hi_eq_s1 <= frame_hi == landed_hi;
    landed_lo_ok_s1 <= frame_lo <= landed_lo;
    {age_borrow_s1, age_lo_s1} <= {1'b0, newest_lo} - {1'b0, frame_lo};
    {age_hi_borrow_s1, age_hi_s1} <= {1'b0, newest_hi} - {1'b0, frame_hi};
    {age_hi_less_borrow_s1, age_hi_less_s1} <= {1'b0, newest_hi} - {1'b0, frame_hi} - 1'b1;
    mask_s1 <= rule_mask;
    live_s1 <= rule_live;
    landed_valid_s1 <= rule_landed_valid;
  end

  // A frame above the newest has a negative age and is never too old
  wire [VRB_FRAME_W-1:0] age = {age_borrow_s1 ? age_hi_less_s1 : age_hi_s1, age_lo_s1};
  wire age_negative = age_borrow_s1 ? age_hi_less_borrow_s1 : age_hi_borrow_s1;
  wire too_old = !age_negative && (|(age & ~mask_s1));
  wire below_start = below_hi_s1 || (start_hi_eq_s1 && below_lo_s1);
  wire landed = landed_hi_above_s1 || (landed_hi_eq_s1 && landed_lo_ok_s1);

  always @(posedge clk) begin
    rule_expired   <= live_s1 && (below_start || too_old);
    rule_landed_ok <= live_s1 && landed_valid_s1 && landed;
  end

endmodule

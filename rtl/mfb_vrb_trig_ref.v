// Reference voltage sample and window spans of the trigger at the head of the queue
//
// We take the 68-bit time of arrival 16 bits a clock and multiply each piece by RATIO as three
// registered partial products, which the next clock folds into a running carry. Once the fifth
// piece is folded in, the product's bits 75:12 are added to OFFSET in two 32-bit halves. The
// result waits here until the sweep takes it, so the next trigger is worked out while the
// current one is swept.
module mfb_vrb_trig_ref (
    clk,
    rst_n,
    queue_valid,
    ref_pop,
    queue_rdata,
    regs_ratio,
    regs_offset,
    regs_pre,
    regs_post,
    ref_valid,
    sweep_take,
    ref_words,
    ref_t,
    ref_low,
    ref_high,
    ref_trial,
    ref_beam,
    ref_busy
);

  `include "mfb_vrb_defs.vh"

  localparam PIECE_W = 16;
  localparam HALF_PIECE_W = PIECE_W / 2;
  localparam PIECES = 5;
  localparam PRODUCT_W = PIECES * PIECE_W;
  localparam PARTIAL_HIGH_W = VRB_RATIO_W;
  localparam CARRY_W = VRB_RATIO_W + 1;
  localparam SUM_W = PIECE_W + CARRY_W;
  localparam HALF_SHIFT = VRB_RATIO_FRAC + 1;
  localparam T_SHIFT = VRB_RATIO_FRAC + 4;
  localparam SPAN_W = VRB_PRE_W + 1;
  localparam HALF_W = VRB_RATIO_W + 7 - HALF_SHIFT;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOAD = 3'd1;
  localparam [2:0] ST_MULTIPLY = 3'd2;
  localparam [2:0] ST_FINISH = 3'd3;
  localparam [2:0] ST_ADD_LOW = 3'd4;
  localparam [2:0] ST_ADD_HIGH = 3'd5;
  localparam [2:0] ST_READY = 3'd6;
  localparam [2:0] LAST_PIECE = PIECES - 1;

  input wire clk;
  input wire rst_n;

  input wire queue_valid;
  output wire ref_pop;
  input wire [127:0] queue_rdata;

  input wire [VRB_RATIO_W-1:0] regs_ratio;
  input wire [63:0] regs_offset;
  input wire [VRB_PRE_W-1:0] regs_pre;
  input wire [VRB_PRE_W-1:0] regs_post;

  output wire ref_valid;
  input wire sweep_take;
  output reg [127:0] ref_words;
  output reg [63:0] ref_t;
  output reg [SPAN_W-1:0] ref_low;
  output reg [SPAN_W-1:0] ref_high;
  output wire [VRB_TRIAL_W-1:0] ref_trial;
  output wire [VRB_BEAM_W-1:0] ref_beam;
  output wire ref_busy;

  reg [2:0] ref_state;
  reg [2:0] ref_piece;
  reg ref_partial_valid;

  // Multiplier
  reg [VRB_TOA_W-1:0] ref_toa;
  reg [HALF_PIECE_W+PIECE_W-1:0] ref_partial_even;
  reg [HALF_PIECE_W+PIECE_W-1:0] ref_partial_odd;
  reg [PARTIAL_HIGH_W-1:0] ref_partial_high;
  reg [CARRY_W-1:0] ref_carry;
  // The product's low twelve bits fall below t
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PRODUCT_W-1:0] ref_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [HALF_W-1:0] ref_half;
  reg ref_t_carry;

  // Sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_state <= ST_IDLE;
      ref_piece <= 3'd0;
      ref_partial_valid <= 1'b0;
    end else begin
      ref_partial_valid <= (ref_state == ST_MULTIPLY);
      case (ref_state)
        ST_IDLE: begin
          if (queue_valid) begin
            ref_state <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          ref_state <= ST_MULTIPLY;
          ref_piece <= 3'd0;
        end
        ST_MULTIPLY: begin
          ref_piece <= ref_piece + 1'b1;
          if (ref_piece == LAST_PIECE) begin
            ref_state <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          ref_state <= ST_ADD_LOW;
        end
        ST_ADD_LOW: begin
          ref_state <= ST_ADD_HIGH;
        end
        ST_ADD_HIGH: begin
          ref_state <= ST_READY;
        end
        ST_READY: begin
          if (sweep_take) begin
            ref_state <= ST_IDLE;
          end
        end
        default: begin
          ref_state <= ST_IDLE;
        end
      endcase
    end
  end

  assign ref_pop   = (ref_state == ST_IDLE) && queue_valid;
  assign ref_valid = (ref_state == ST_READY);
  assign ref_busy  = (ref_state != ST_IDLE);

  // Trigger words, read from the queue the clock after the pop
  always @(posedge clk) begin
    if (ref_state == ST_LOAD) begin
      ref_words <= queue_rdata;
    end
  end

  assign ref_trial = ref_words[64+VRB_TW1_TRIAL_LSB+:VRB_TRIAL_W];
  assign ref_beam  = ref_words[64+VRB_TW1_BEAM_LSB+:VRB_BEAM_W];

  wire [VRB_LEVEL_W-1:0] ref_level = ref_words[64+VRB_TW1_LEVEL_LSB+:VRB_LEVEL_W];

  // Partial products of one 16-bit piece of toa. The piece's product with the low 16 bits of RATIO
  // is formed from its two bytes, because a 16 by 16 multiply in one clock missed the clock.
  always @(posedge clk) begin
    if (ref_state == ST_LOAD) begin
      ref_toa <= {queue_rdata[63:0], queue_rdata[64+VRB_TW1_FRAC_LSB+:4]};
    end else if (ref_state == ST_MULTIPLY) begin
      ref_toa <= ref_toa >> PIECE_W;
    end
    if (ref_state == ST_MULTIPLY) begin
      ref_partial_even <= ref_toa[HALF_PIECE_W-1:0] * regs_ratio[PIECE_W-1:0];
      ref_partial_odd  <= ref_toa[PIECE_W-1:HALF_PIECE_W] * regs_ratio[PIECE_W-1:0];
      ref_partial_high <= ref_toa[PIECE_W-1:0] * regs_ratio[VRB_RATIO_W-1:PIECE_W];
    end
  end

  // Running sum, one 16-bit word of the product a clock
  wire [SUM_W-1:0] ref_sum = {{(SUM_W - HALF_PIECE_W - PIECE_W) {1'b0}}, ref_partial_even} +
      {{(SUM_W - 2 * PIECE_W) {1'b0}}, ref_partial_odd, {HALF_PIECE_W{1'b0}}} +
      {{(SUM_W - PARTIAL_HIGH_W - PIECE_W) {1'b0}}, ref_partial_high, {PIECE_W{1'b0}}} +
      {{(SUM_W - CARRY_W) {1'b0}}, ref_carry};

  always @(posedge clk) begin
    if (ref_state == ST_LOAD) begin
      ref_carry <= {CARRY_W{1'b0}};
    end else if (ref_partial_valid) begin
      ref_carry   <= ref_sum[SUM_W-1:PIECE_W];
      ref_product <= {ref_sum[PIECE_W-1:0], ref_product[PRODUCT_W-1:PIECE_W]};
    end
  end

  // Half the pulse width, and the spans before and after the centre
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VRB_RATIO_W+6:0] ref_width = {7'd0, regs_ratio} << ref_level;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (ref_state == ST_MULTIPLY) begin
      ref_half <= ref_width[VRB_RATIO_W+6:HALF_SHIFT];
    end
    if (ref_state == ST_ADD_LOW) begin
      ref_low  <= {{(SPAN_W - HALF_W) {1'b0}}, ref_half} + {1'b0, regs_pre};
      ref_high <= {{(SPAN_W - HALF_W) {1'b0}}, ref_half} + {1'b0, regs_post};
    end
  end

  // t = product / 2^12 + OFFSET, in two halves
  wire [32:0] ref_t_low_sum = {1'b0, ref_product[T_SHIFT+:32]} + {1'b0, regs_offset[31:0]};
  wire [31:0] ref_t_high_sum = ref_product[T_SHIFT+32+:32] + regs_offset[63:32] +
      {31'd0, ref_t_carry};

  always @(posedge clk) begin
    if (ref_state == ST_ADD_LOW) begin
      ref_t[31:0] <= ref_t_low_sum[31:0];
      ref_t_carry <= ref_t_low_sum[32];
    end
    if (ref_state == ST_ADD_HIGH) begin
      ref_t[63:32] <= ref_t_high_sum;
    end
  end

endmodule

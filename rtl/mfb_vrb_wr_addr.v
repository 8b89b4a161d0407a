// Ring address of a slot, base + slot * 2^SHIFT, modulo 2^64, one clock after the slot
module mfb_vrb_wr_addr #(
    parameter SHIFT = 4
) (
    clk,
    regs_f,
    regs_base,
    slot_beam,
    slot_frame,
    slot_channel,
    slot_address
);

  `include "mfb_vrb_defs.vh"

  localparam POS_W = VRB_BEAM_W + VRB_F_MAX;
  localparam SLOT_W = POS_W + VRB_CHANNEL_W;
  localparam POS_LSB = SHIFT + VRB_CHANNEL_W;
  localparam HIGH_LSB = SHIFT + SLOT_W;
  localparam HIGH_W = 64 - HIGH_LSB;

  input wire clk;
  input wire [VRB_F_W-1:0] regs_f;
  // The bits below SHIFT are zero by the register's alignment
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [63:0] regs_base;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VRB_BEAM_W-1:0] slot_beam;
  input wire [VRB_F_MAX-1:0] slot_frame;
  input wire [VRB_CHANNEL_W-1:0] slot_channel;
  output wire [63:0] slot_address;

  // The ring settings change only while the block is drained, so the beam offsets, the frame
  // mask and the incremented upper base are taken from registers a clock behind them.
  reg [VRB_F_MAX-1:0] frame_mask;
  reg [HIGH_W-1:0] high_inc;
  reg [POS_W-1:0] beam_offset[0:VRB_BEAMS-1];

  always @(posedge clk) begin
    frame_mask <= ~({VRB_F_MAX{1'b1}} << regs_f);
    high_inc   <= regs_base[63:HIGH_LSB] + 1'b1;
  end

  genvar beam;
  generate
    for (beam = 0; beam < VRB_BEAMS; beam = beam + 1) begin : g_beam
      localparam [POS_W-1:0] BEAM_ID = beam;

      always @(posedge clk) begin
        beam_offset[beam] <= BEAM_ID << regs_f;
      end
    end
  endgenerate

  // Channel sum and ring position
  // The slot sum is split at the channel, and the channel's part and the position are
  // registered, because one add of the whole slot missed the clock in the large build.
  reg [VRB_CHANNEL_W:0] channel_sum_q;
  reg [POS_W-1:0] position_q;

  always @(posedge clk) begin
    channel_sum_q <= {1'b0, regs_base[POS_LSB-1:SHIFT]} + {1'b0, slot_channel};
    position_q <= beam_offset[slot_beam] | {{VRB_BEAM_W{1'b0}}, slot_frame & frame_mask};
  end

  // Position sum, and the carry selects the upper base
  wire [POS_W:0] position_sum = {1'b0, regs_base[HIGH_LSB-1:POS_LSB]} + {1'b0, position_q} +
      {{POS_W{1'b0}}, channel_sum_q[VRB_CHANNEL_W]};
  wire [HIGH_W-1:0] high = position_sum[POS_W] ? high_inc : regs_base[63:HIGH_LSB];

  assign slot_address = {
    high, position_sum[POS_W-1:0], channel_sum_q[VRB_CHANNEL_W-1:0], {SHIFT{1'b0}}
  };

endmodule

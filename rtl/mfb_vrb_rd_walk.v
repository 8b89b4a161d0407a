// Window walker of the reader. Each dump's start item becomes a header entry and each channel
// item one packet entry per frame, in ascending order, one a clock, and the last channel is
// followed by a trailer entry with the cut flags of all channels. The trigger words and the
// reference sample wait in a holding register until the dump's header item has been taken.
module mfb_vrb_rd_walk (
    clk,
    rst_n,
    trig_win_valid,
    rd_win_ready,
    trig_win_start,
    trig_win_words,
    trig_win_ref,
    trig_win_beam,
    trig_win_channel,
    trig_win_frame,
    trig_win_frames,
    trig_win_cut,
    trig_win_last,
    walk_valid,
    walk_ready,
    walk_kind,
    walk_beam,
    walk_channel,
    walk_frame,
    walk_cut,
    walk_words,
    walk_ref,
    walk_header_taken
);

  `include "mfb_vrb_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire trig_win_valid;
  output wire rd_win_ready;
  input wire trig_win_start;
  input wire [127:0] trig_win_words;
  input wire [63:0] trig_win_ref;
  input wire [VRB_BEAM_W-1:0] trig_win_beam;
  input wire [VRB_CHANNEL_W-1:0] trig_win_channel;
  input wire [VRB_FRAME_W-1:0] trig_win_frame;
  input wire [VRB_COUNT_W-1:0] trig_win_frames;
  input wire trig_win_cut;
  input wire trig_win_last;

  output wire walk_valid;
  input wire walk_ready;
  output wire [1:0] walk_kind;
  output reg [VRB_BEAM_W-1:0] walk_beam;
  output reg [VRB_CHANNEL_W-1:0] walk_channel;
  output reg [VRB_FRAME_W-1:0] walk_frame;
  output reg walk_cut;
  output reg [127:0] walk_words;
  output reg [63:0] walk_ref;
  input wire walk_header_taken;

  localparam [VRB_COUNT_W-1:0] ONE_LEFT = 1;

  reg walk_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_live <= 1'b0;
    end else begin
      walk_live <= 1'b1;
    end
  end

  localparam LOW_W = VRB_FRAME_W / 2;
  localparam HIGH_W = VRB_FRAME_W - LOW_W;

  reg hold_valid;
  reg header_pending;
  reg channel_valid;
  reg [VRB_COUNT_W-1:0] frames_left;
  reg channel_last;
  reg trailer_pending;
  // The frame's upper half plus one is kept ready, so the frame steps without a carry chain
  // across all of its bits
  reg [HIGH_W-1:0] walk_high_next;

  // Entries in dump order: header, then the packets of each channel, then the trailer
  assign walk_valid = header_pending || channel_valid || trailer_pending;
  assign walk_kind = header_pending ? VRB_KIND_HEADER : channel_valid ? VRB_KIND_PACKET :
      VRB_KIND_TRAILER;

  wire walk_take = walk_valid && walk_ready;
  wire packet_take = walk_take && !header_pending && channel_valid;
  wire trailer_take = walk_take && !header_pending && !channel_valid;
  wire channel_done = packet_take && (frames_left == ONE_LEFT);

  // A start item waits for the previous dump's header item to leave the holding register
  wire start_room = !hold_valid && !header_pending && !channel_valid && !trailer_pending;
  wire channel_room = !trailer_pending && (!channel_valid || channel_done);
  assign rd_win_ready = walk_live && (trig_win_start ? start_room : channel_room);

  wire accept = trig_win_valid && rd_win_ready;
  wire accept_start = accept && trig_win_start;
  wire accept_channel = accept && !trig_win_start;

  always @(posedge clk) begin
    if (accept_start) begin
      walk_words <= trig_win_words;
      walk_ref   <= trig_win_ref;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      header_pending <= 1'b0;
      channel_valid <= 1'b0;
      frames_left <= {VRB_COUNT_W{1'b0}};
      channel_last <= 1'b0;
      trailer_pending <= 1'b0;
      walk_beam <= {VRB_BEAM_W{1'b0}};
      walk_channel <= {VRB_CHANNEL_W{1'b0}};
      walk_frame <= {VRB_FRAME_W{1'b0}};
      walk_high_next <= {{(HIGH_W - 1) {1'b0}}, 1'b1};
      walk_cut <= 1'b0;
    end else begin
      if (walk_header_taken) begin
        hold_valid <= 1'b0;
      end
      if (walk_take && header_pending) begin
        header_pending <= 1'b0;
      end
      if (trailer_take) begin
        trailer_pending <= 1'b0;
      end

      if (accept_start) begin
        hold_valid <= 1'b1;
        header_pending <= 1'b1;
        walk_beam <= trig_win_beam;
        walk_cut <= 1'b0;
      end

      // Next frame of the channel, or the trailer after the last channel
      if (packet_take) begin
        walk_frame[LOW_W-1:0] <= walk_frame[LOW_W-1:0] + 1'b1;
        if (&walk_frame[LOW_W-1:0]) begin
          walk_frame[VRB_FRAME_W-1:LOW_W] <= walk_high_next;
          walk_high_next <= walk_high_next + 1'b1;
        end
        frames_left <= frames_left - 1'b1;
        if (channel_done) begin
          channel_valid   <= 1'b0;
          trailer_pending <= channel_last;
        end
      end

      if (accept_channel) begin
        channel_valid <= 1'b1;
        walk_channel <= trig_win_channel;
        walk_frame <= trig_win_frame;
        walk_high_next <= trig_win_frame[VRB_FRAME_W-1:LOW_W] + 1'b1;
        frames_left <= trig_win_frames;
        channel_last <= trig_win_last;
        walk_cut <= walk_cut || trig_win_cut;
      end
    end
  end

endmodule

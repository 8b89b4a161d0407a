// Dump stream formatter
//
// Each item from the reader becomes one beat, except a start item, which becomes the two header
// beats and is taken with the second. Packet states are tallied as their beats are built, and
// the end item's trailer carries the tallies, the cut flag and the dump's sequence number. A
// two-entry output buffer with a registered ready keeps one beat a clock under backpressure.
module mfb_vrb_dump (
    clk,
    rst_n,
    rd_item_valid,
    dump_item_ready,
    rd_item_kind,
    rd_item_data,
    rd_item_ref,
    rd_item_index,
    rd_item_channel,
    rd_item_beam,
    rd_item_state,
    rd_item_cut,
    m_axis_dump_tdata,
    m_axis_dump_tuser,
    m_axis_dump_tlast,
    m_axis_dump_tvalid,
    m_axis_dump_tready,
    dump_busy,
    dump_cnt_dump,
    dump_cnt_cut,
    dump_cnt_state_valid,
    dump_cnt_state
);

  `include "mfb_vrb_defs.vh"

  localparam BEAT_TUSER_LSB = 128;
  localparam BEAT_TLAST = 130;
  localparam BEAT_W = 131;

  input wire clk;
  input wire rst_n;

  input wire rd_item_valid;
  output wire dump_item_ready;
  input wire [1:0] rd_item_kind;
  input wire [127:0] rd_item_data;
  input wire [63:0] rd_item_ref;
  input wire [VRB_INDEX_W-1:0] rd_item_index;
  input wire [VRB_CHANNEL_W-1:0] rd_item_channel;
  input wire [VRB_BEAM_W-1:0] rd_item_beam;
  input wire [VRB_STATE_W-1:0] rd_item_state;
  input wire rd_item_cut;

  output wire [127:0] m_axis_dump_tdata;
  output wire [1:0] m_axis_dump_tuser;
  output wire m_axis_dump_tlast;
  output wire m_axis_dump_tvalid;
  input wire m_axis_dump_tready;

  output wire dump_busy;
  output reg dump_cnt_dump;
  output reg dump_cnt_cut;
  output reg dump_cnt_state_valid;
  output reg [VRB_STATE_W-1:0] dump_cnt_state;

  // Dumps started and not yet closed by an accepted trailer. A new dump can start while the
  // previous trailer still waits in the output buffer, so this counts to two.
  reg [1:0] dump_open;
  reg dump_header_second;
  reg [VRB_SEQUENCE_W-1:0] dump_sequence;
  reg [VRB_DT_COUNT_W-1:0] dump_count_valid;
  reg [VRB_DT_COUNT_W-1:0] dump_count_expired;
  reg [VRB_DT_COUNT_W-1:0] dump_count_missing;
  reg [VRB_DT_COUNT_W-1:0] dump_count_unwritten;
  reg [VRB_DT_COUNT_W-1:0] dump_count_read_error;

  // Items are taken only once out of reset
  reg dump_live;

  // Output buffer
  reg dump_out_valid;
  reg [BEAT_W-1:0] dump_out_beat;
  reg dump_skid_valid;
  reg [BEAT_W-1:0] dump_skid_beat;

  // Beat building
  wire can_push = dump_live && !dump_skid_valid;
  wire item_header = (rd_item_kind == VRB_KIND_HEADER);
  wire item_packet = (rd_item_kind == VRB_KIND_PACKET);
  wire item_trailer = (rd_item_kind == VRB_KIND_TRAILER);
  wire push = rd_item_valid && can_push;
  wire push_header_first = push && item_header && !dump_header_second;
  wire push_header_second = push && item_header && dump_header_second;
  wire push_packet = push && item_packet;
  wire push_trailer = push && item_trailer;

  assign dump_item_ready = can_push && (!item_header || dump_header_second);

  reg [127:0] beat_data;
  always @(*) begin
    beat_data = {128{1'b0}};
    case (rd_item_kind)
      VRB_KIND_HEADER: begin
        if (dump_header_second) begin
          beat_data[0+:VRB_SEQUENCE_W] = dump_sequence;
          beat_data[127:64] = rd_item_ref;
        end else begin
          beat_data = rd_item_data;
        end
      end
      VRB_KIND_PACKET: begin
        beat_data[VRB_DP_INDEX_LSB+:VRB_INDEX_W] = rd_item_index;
        beat_data[VRB_DP_CHANNEL_LSB+:VRB_CHANNEL_W] = rd_item_channel;
        beat_data[VRB_DP_BEAM_LSB+:VRB_BEAM_W] = rd_item_beam;
        beat_data[VRB_DP_STATE_LSB+:VRB_STATE_W] = rd_item_state;
      end
      VRB_KIND_TRAILER: begin
        beat_data[VRB_DT_VALID_LSB+:VRB_DT_COUNT_W] = dump_count_valid;
        beat_data[VRB_DT_EXPIRED_LSB+:VRB_DT_COUNT_W] = dump_count_expired;
        beat_data[VRB_DT_MISSING_LSB+:VRB_DT_COUNT_W] = dump_count_missing;
        beat_data[VRB_DT_UNWRITTEN_LSB+:VRB_DT_COUNT_W] = dump_count_unwritten;
        beat_data[VRB_DT_READ_ERROR_LSB+:VRB_DT_COUNT_W] = dump_count_read_error;
        beat_data[VRB_DT_CUT_BIT] = rd_item_cut;
        beat_data[VRB_DT_SEQUENCE_LSB+:VRB_SEQUENCE_W] = dump_sequence;
      end
      default: begin
        beat_data = rd_item_data;
      end
    endcase
  end

  wire [BEAT_W-1:0] beat = {item_trailer, rd_item_kind, beat_data};

  // Dump state and tallies
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_header_second    <= 1'b0;
      dump_sequence         <= {VRB_SEQUENCE_W{1'b0}};
      dump_count_valid      <= {VRB_DT_COUNT_W{1'b0}};
      dump_count_expired    <= {VRB_DT_COUNT_W{1'b0}};
      dump_count_missing    <= {VRB_DT_COUNT_W{1'b0}};
      dump_count_unwritten  <= {VRB_DT_COUNT_W{1'b0}};
      dump_count_read_error <= {VRB_DT_COUNT_W{1'b0}};
    end else begin
      if (push_header_first) begin
        dump_header_second <= 1'b1;
      end else if (push_header_second) begin
        dump_header_second <= 1'b0;
      end
      if (push_packet) begin
        case (rd_item_state)
          VRB_STATE_VALID: dump_count_valid <= dump_count_valid + 1'b1;
          VRB_STATE_EXPIRED: dump_count_expired <= dump_count_expired + 1'b1;
          VRB_STATE_MISSING: dump_count_missing <= dump_count_missing + 1'b1;
          VRB_STATE_UNWRITTEN: dump_count_unwritten <= dump_count_unwritten + 1'b1;
          VRB_STATE_READ_ERROR: dump_count_read_error <= dump_count_read_error + 1'b1;
          default: ;
        endcase
      end
      if (push_trailer) begin
        dump_sequence         <= dump_sequence + 1'b1;
        dump_count_valid      <= {VRB_DT_COUNT_W{1'b0}};
        dump_count_expired    <= {VRB_DT_COUNT_W{1'b0}};
        dump_count_missing    <= {VRB_DT_COUNT_W{1'b0}};
        dump_count_unwritten  <= {VRB_DT_COUNT_W{1'b0}};
        dump_count_read_error <= {VRB_DT_COUNT_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_live <= 1'b0;
    end else begin
      dump_live <= 1'b1;
    end
  end

  // Output buffer
  wire out_take = dump_out_valid && m_axis_dump_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_out_valid  <= 1'b0;
      dump_skid_valid <= 1'b0;
    end else if (can_push) begin
      if (!dump_out_valid || out_take) begin
        dump_out_valid <= push;
      end else if (push) begin
        dump_skid_valid <= 1'b1;
      end
    end else if (out_take) begin
      dump_skid_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (can_push) begin
      if (!dump_out_valid || out_take) begin
        dump_out_beat <= beat;
      end else begin
        dump_skid_beat <= beat;
      end
    end else if (out_take) begin
      dump_out_beat <= dump_skid_beat;
    end
  end

  assign m_axis_dump_tvalid = dump_out_valid;
  assign m_axis_dump_tdata  = dump_out_beat[127:0];
  assign m_axis_dump_tuser  = dump_out_beat[BEAT_TUSER_LSB+:2];
  assign m_axis_dump_tlast  = dump_out_beat[BEAT_TLAST];

  // Counter events on the accepted beats
  wire out_packet = out_take && (m_axis_dump_tuser == VRB_KIND_PACKET);
  wire out_trailer = out_take && m_axis_dump_tlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_open            <= 2'd0;
      dump_cnt_dump        <= 1'b0;
      dump_cnt_cut         <= 1'b0;
      dump_cnt_state_valid <= 1'b0;
      dump_cnt_state       <= {VRB_STATE_W{1'b0}};
    end else begin
      dump_open            <= dump_open + {1'b0, push_header_first} - {1'b0, out_trailer};
      dump_cnt_dump        <= out_trailer;
      dump_cnt_cut         <= out_trailer && m_axis_dump_tdata[VRB_DT_CUT_BIT];
      dump_cnt_state_valid <= out_packet;
      dump_cnt_state       <= m_axis_dump_tdata[VRB_DP_STATE_LSB+:VRB_STATE_W];
    end
  end

  // The trailer's count event is still on its way to the registers for a clock after the
  // trailer leaves, so busy covers that clock too
  assign dump_busy = (dump_open != 2'd0) || dump_cnt_dump || dump_out_valid;

endmodule

// Dump stream checks: handshakes, the order of beats within a dump, the trailer's tallies
module mfb_vrb_dump_checker (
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

  input logic clk;
  input logic rst_n;
  input logic rd_item_valid;
  input logic dump_item_ready;
  input logic [1:0] rd_item_kind;
  input logic [127:0] rd_item_data;
  input logic [63:0] rd_item_ref;
  input logic [VRB_INDEX_W-1:0] rd_item_index;
  input logic [VRB_CHANNEL_W-1:0] rd_item_channel;
  input logic [VRB_BEAM_W-1:0] rd_item_beam;
  input logic [VRB_STATE_W-1:0] rd_item_state;
  input logic rd_item_cut;
  input logic [127:0] m_axis_dump_tdata;
  input logic [1:0] m_axis_dump_tuser;
  input logic m_axis_dump_tlast;
  input logic m_axis_dump_tvalid;
  input logic m_axis_dump_tready;
  input logic dump_busy;
  input logic dump_cnt_dump;
  input logic dump_cnt_cut;
  input logic dump_cnt_state_valid;
  input logic [VRB_STATE_W-1:0] dump_cnt_state;

  wire beat_take = m_axis_dump_tvalid && m_axis_dump_tready;
  wire [VRB_STATE_W-1:0] beat_state = m_axis_dump_tdata[VRB_DP_STATE_LSB+:VRB_STATE_W];

`include "mfb_vrb_dump_place.svh"

  // Tallies of the dump so far, and the dumps sent
  logic [VRB_SEQUENCE_W-1:0] dumps_sent;
  logic [VRB_DT_COUNT_W-1:0] tally[5];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dumps_sent <= '0;
      for (int i = 0; i < 5; i++) tally[i] <= '0;
    end else if (beat_take && place == PLACE_PACKET) begin
      if (m_axis_dump_tlast) begin
        dumps_sent <= dumps_sent + 1'b1;
        for (int i = 0; i < 5; i++) tally[i] <= '0;
      end else if (beat_state < 5) begin
        tally[beat_state] <= tally[beat_state] + 1'b1;
      end
    end
  end

  // Start items taken against header pairs and trailers sent
  int unsigned starts_taken;
  int unsigned ends_taken;
  int unsigned pairs_sent;
  int unsigned trailers_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_taken <= 0;
      ends_taken <= 0;
      pairs_sent <= 0;
      trailers_sent <= 0;
    end else begin
      if (rd_item_valid && dump_item_ready && rd_item_kind == VRB_KIND_HEADER) starts_taken <= starts_taken + 1;
      if (rd_item_valid && dump_item_ready && rd_item_kind == VRB_KIND_TRAILER) ends_taken <= ends_taken + 1;
      if (beat_take && place == PLACE_HEADER1) pairs_sent <= pairs_sent + 1;
      if (beat_take && m_axis_dump_tlast) trailers_sent <= trailers_sent + 1;
    end
  end

  a_pair_per_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    pairs_sent <= starts_taken && starts_taken <= pairs_sent + 2);

  a_trailer_per_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    trailers_sent <= ends_taken && ends_taken <= trailers_sent + 2);

  // Progress: an offered item is taken within 8 clocks, as the formal proof has it
  mfb_vrb_progress_checker #(
      .BOUND(8)
  ) u_progress (
      .clk    (clk),
      .rst_n  (rst_n),
      .waiting(rd_item_valid),
      .moved  (dump_item_ready),
      .ready  (m_axis_dump_tready)
  );

  // Reset
  // A flop that saw no falling reset edge holds its power-up value until the first rising edge
  // in reset, so the checks start once the reset has been low at a rising edge.
  logic reset_held = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_held <= 1'b1;

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !m_axis_dump_tvalid && !dump_item_ready);

  // Items held by the reader, beats held by the formatter
  a_item_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rd_item_valid && !dump_item_ready |=> !rst_n ||
      (rd_item_valid && $stable(rd_item_kind) && $stable(rd_item_data) && $stable(rd_item_ref) &&
       $stable(rd_item_index) && $stable(rd_item_channel) && $stable(rd_item_beam) &&
       $stable(rd_item_state) && $stable(rd_item_cut)));

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axis_dump_tvalid && !m_axis_dump_tready |=> !rst_n ||
      (m_axis_dump_tvalid && $stable(m_axis_dump_tdata) && $stable(m_axis_dump_tuser) &&
       $stable(m_axis_dump_tlast)));

  // A dump is two headers, packets each with D data beats when valid, and a trailer
  a_header0_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_dump_tvalid && place == PLACE_HEADER0 |->
      m_axis_dump_tuser == VRB_KIND_HEADER && !m_axis_dump_tlast);

  a_header1_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_dump_tvalid && place == PLACE_HEADER1 |->
      m_axis_dump_tuser == VRB_KIND_HEADER && !m_axis_dump_tlast &&
      m_axis_dump_tdata[VRB_SEQUENCE_W-1:0] == dumps_sent &&
      m_axis_dump_tdata[63:VRB_SEQUENCE_W] == '0);

  a_packet_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_dump_tvalid && place == PLACE_PACKET |->
      (m_axis_dump_tuser == VRB_KIND_PACKET && !m_axis_dump_tlast && beat_state <= 4) ||
      (m_axis_dump_tuser == VRB_KIND_TRAILER && m_axis_dump_tlast));

  a_data_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_dump_tvalid && place == PLACE_DATA |->
      m_axis_dump_tuser == VRB_KIND_DATA && !m_axis_dump_tlast);

  a_packet_zero_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_dump_tvalid && m_axis_dump_tuser == VRB_KIND_PACKET |->
      m_axis_dump_tdata[127:VRB_DP_STATE_LSB+VRB_STATE_W] == '0 &&
      m_axis_dump_tdata[VRB_DP_BEAM_LSB-1:VRB_DP_CHANNEL_LSB+VRB_CHANNEL_W] == '0 &&
      m_axis_dump_tdata[VRB_DP_STATE_LSB-1:VRB_DP_BEAM_LSB+VRB_BEAM_W] == '0);

  // The trailer carries this dump's tallies and the header's sequence number
  a_trailer_tallies :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_dump_tvalid && m_axis_dump_tuser == VRB_KIND_TRAILER |->
      m_axis_dump_tdata[VRB_DT_VALID_LSB+:VRB_DT_COUNT_W] == tally[VRB_STATE_VALID] &&
      m_axis_dump_tdata[VRB_DT_EXPIRED_LSB+:VRB_DT_COUNT_W] == tally[VRB_STATE_EXPIRED] &&
      m_axis_dump_tdata[VRB_DT_MISSING_LSB+:VRB_DT_COUNT_W] == tally[VRB_STATE_MISSING] &&
      m_axis_dump_tdata[VRB_DT_UNWRITTEN_LSB+:VRB_DT_COUNT_W] == tally[VRB_STATE_UNWRITTEN] &&
      m_axis_dump_tdata[VRB_DT_READ_ERROR_LSB+:VRB_DT_COUNT_W] == tally[VRB_STATE_READ_ERROR] &&
      m_axis_dump_tdata[VRB_DT_SEQUENCE_LSB+:VRB_SEQUENCE_W] == dumps_sent &&
      m_axis_dump_tdata[VRB_DT_SEQUENCE_LSB-1:VRB_DT_CUT_BIT+1] == '0);

  // Counter events follow the accepted beats by a clock
  a_state_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) |->
      dump_cnt_state_valid == $past(beat_take && m_axis_dump_tuser == VRB_KIND_PACKET) &&
      (!dump_cnt_state_valid || dump_cnt_state == $past(beat_state)));

  a_dump_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) |->
      dump_cnt_dump == $past(beat_take && m_axis_dump_tlast) &&
      dump_cnt_cut == $past(beat_take && m_axis_dump_tlast && m_axis_dump_tdata[VRB_DT_CUT_BIT]));

  // Busy from the first header until the trailer's event has gone out
  a_busy_in_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
    place != PLACE_HEADER0 || m_axis_dump_tvalid || dump_cnt_dump |-> dump_busy);

endmodule

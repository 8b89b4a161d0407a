// Every start item becomes one header pair and every end item one trailer, in a well-formed dump
module mfb_vrb_dump_frame_formal (
    input logic clk,
    input logic rst_n,
    input logic rd_item_valid,
    input logic [1:0] rd_item_kind,
    input logic [127:0] rd_item_data,
    input logic [63:0] rd_item_ref,
    input logic [63:0] rd_item_index,
    input logic [3:0] rd_item_channel,
    input logic rd_item_beam,
    input logic [2:0] rd_item_state,
    input logic rd_item_cut,
    input logic m_axis_dump_tready
);

`include "mfb_vrb_defs.vh"

  // Longest run of clocks in which an item is offered and none is taken, while the stream
  // never holds ready low for more than two clocks in a row
  localparam int STALL_BOUND = 8;

  logic dump_item_ready;
  logic [127:0] m_axis_dump_tdata;
  logic [1:0] m_axis_dump_tuser;
  logic m_axis_dump_tlast;
  logic m_axis_dump_tvalid;
  logic dump_busy;

  mfb_vrb_dump dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rd_item_valid       (rd_item_valid),
      .dump_item_ready     (dump_item_ready),
      .rd_item_kind        (rd_item_kind),
      .rd_item_data        (rd_item_data),
      .rd_item_ref         (rd_item_ref),
      .rd_item_index       (rd_item_index),
      .rd_item_channel     (rd_item_channel),
      .rd_item_beam        (rd_item_beam),
      .rd_item_state       (rd_item_state),
      .rd_item_cut         (rd_item_cut),
      .m_axis_dump_tdata   (m_axis_dump_tdata),
      .m_axis_dump_tuser   (m_axis_dump_tuser),
      .m_axis_dump_tlast   (m_axis_dump_tlast),
      .m_axis_dump_tvalid  (m_axis_dump_tvalid),
      .m_axis_dump_tready  (m_axis_dump_tready),
      .dump_busy           (dump_busy),
      .dump_cnt_dump       (),
      .dump_cnt_cut        (),
      .dump_cnt_state_valid(),
      .dump_cnt_state      ()
  );

  // Reset once at the start
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb begin
    if (init) assume (!rst_n);
    else assume (rst_n);
  end

  // The reader holds an item until it is taken
  logic held_valid;
  logic [1:0] held_kind;
  logic [2:0] held_state;
  always_ff @(posedge clk) begin
    held_valid <= rst_n && rd_item_valid && !dump_item_ready;
    held_kind  <= rd_item_kind;
    held_state <= rd_item_state;
  end
  always_comb begin
    if (held_valid) assume (rd_item_valid && rd_item_kind == held_kind && rd_item_state == held_state);
  end

  // The reader's items form dumps: start, packets each followed by D data items when valid, end
  wire item_take = rd_item_valid && dump_item_ready;
  logic item_in_dump;
  logic [VRB_BEAT_W-1:0] item_data_left;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_in_dump <= 1'b0;
      item_data_left <= '0;
    end else if (item_take) begin
      case (rd_item_kind)
        VRB_KIND_HEADER: item_in_dump <= 1'b1;
        VRB_KIND_TRAILER: item_in_dump <= 1'b0;
        VRB_KIND_PACKET: begin
          if (rd_item_state == VRB_STATE_VALID) item_data_left <= VRB_BEAT_W'(VRB_DATA_BEATS);
        end
        default: item_data_left <= item_data_left - 1'b1;
      endcase
    end
  end
  always_comb begin
    if (rd_item_valid) begin
      if (!item_in_dump) assume (rd_item_kind == VRB_KIND_HEADER);
      else if (item_data_left != 0) assume (rd_item_kind == VRB_KIND_DATA);
      else assume (rd_item_kind == VRB_KIND_PACKET || rd_item_kind == VRB_KIND_TRAILER);
      if (rd_item_kind == VRB_KIND_PACKET) assume (rd_item_state <= VRB_STATE_READ_ERROR);
    end
  end

  // The stream never holds ready low for more than two clocks
  logic [1:0] ready_low;
  always_ff @(posedge clk) ready_low <= m_axis_dump_tready ? 2'd0 : ready_low + 2'd1;
  always_comb assume (init || ready_low < 2'd2 || m_axis_dump_tready);

  // Place of the next beat in its dump, and starts and ends against header pairs and trailers
  wire beat_take = m_axis_dump_tvalid && m_axis_dump_tready;
  wire [2:0] beat_state = m_axis_dump_tdata[VRB_DP_STATE_LSB+:3];
`include "mfb_vrb_dump_place.svh"
  logic [1:0] starts_ahead;
  logic [1:0] ends_ahead;
  logic [3:0] stall;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starts_ahead <= '0;
      ends_ahead <= '0;
      stall <= '0;
    end else begin
      starts_ahead <= starts_ahead + 2'(item_take && rd_item_kind == VRB_KIND_HEADER) -
          2'(beat_take && place == PLACE_HEADER1);
      ends_ahead <= ends_ahead + 2'(item_take && rd_item_kind == VRB_KIND_TRAILER) -
          2'(beat_take && m_axis_dump_tlast);
      stall <= (rd_item_valid && !item_take) ? stall + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      // Header, header, packets with their data beats, trailer with tlast
      if (m_axis_dump_tvalid) begin
        case (place)
          PLACE_HEADER0, PLACE_HEADER1:
          assert (m_axis_dump_tuser == VRB_KIND_HEADER && !m_axis_dump_tlast);
          PLACE_PACKET:
          assert ((m_axis_dump_tuser == VRB_KIND_PACKET && !m_axis_dump_tlast) ||
                  (m_axis_dump_tuser == VRB_KIND_TRAILER && m_axis_dump_tlast));
          default: assert (m_axis_dump_tuser == VRB_KIND_DATA && !m_axis_dump_tlast);
        endcase
      end

      // One header pair per start item and one trailer per end item, none lost or added
      assert (starts_ahead <= 2'd2 && ends_ahead <= 2'd2);
      if (!dump_busy) assert (starts_ahead == 0 && ends_ahead == 0 && place == PLACE_HEADER0);

      // Progress within a bound
      assert (stall < STALL_BOUND);
    end
  end

  // The proof is not vacuous: a dump with data beats reaches its trailer
  logic data_sent;
  always_ff @(posedge clk) begin
    if (!rst_n) data_sent <= 1'b0;
    else if (beat_take && place == PLACE_DATA) data_sent <= 1'b1;
  end
  always_ff @(posedge clk) begin
    if (rst_n && !init) cover (beat_take && m_axis_dump_tlast && data_sent);
  end

endmodule

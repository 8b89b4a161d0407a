// Ring writer and landed frames. Each complete packet takes a ring entry and is sent as one data
// burst, and once the burst's OKAY is back its tag goes out as a one-beat burst. The W channel
// follows the order in which bursts were offered on AW, and the in-order B responses are matched
// against the same order. Entries retire in packet order, and each beam's landed frame is the
// newest frame but two while every packet it still waits for is of one of its two open frames,
// or else the newest frame of the last packet to retire, less two.
module mfb_vrb_wr #(
    parameter AXI_ID_W = 4
) (
    clk,
    rst_n,
    regs_epoch,
    regs_f,
    regs_data_base,
    regs_tag_base,
    in_beam_live,
    in_beam_newest,
    in_beam_closed,
    in_beam_restarts,
    in_beam_prev,
    in_beam_span,
    in_hdr_fresh,
    in_acc_valid,
    in_acc_beam,
    in_acc_fresh,
    in_acc_shift,
    in_acc_keep,
    in_acc_class,
    in_drop_valid,
    in_drop_beam,
    in_drop_class,
    in_pkt_valid,
    wr_pkt_ready,
    in_pkt_beam,
    in_pkt_channel,
    in_pkt_frame,
    in_pkt_restarts,
    in_pkt_class,
    in_pkt_span,
    in_beat_valid,
    wr_beat_ready,
    in_beat_data,
    in_beat_last,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    wr_beam_landed_valid,
    wr_beam_landed,
    wr_cnt_pkt,
    wr_cnt_err,
    wr_busy
);

  `include "mfb_vrb_defs.vh"

  localparam FW = VRB_FRAME_W;
  localparam BW = VRB_BEAM_W;
  localparam CW = VRB_CHANNEL_W;
  localparam RW = VRB_RESTARTS_W;
  localparam LOW_W = FW / 2;
  localparam HIGH_W = FW - LOW_W;
  localparam D = VRB_DATA_BEATS;
  localparam DEPTH = VRB_WR_PACKETS;
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam BEAM_COUNT_W = $clog2(DEPTH + 3) + 1;
  localparam [PTR_W:0] DEPTH_SIZED = DEPTH;
  localparam [PTR_W:0] LAST_PTR = DEPTH_SIZED - 1'b1;
  localparam [COUNT_W-1:0] FULL = DEPTH;
  localparam [7:0] DATA_LEN = D - 1;
  localparam TAG_FIELDS_W = BW + CW + FW + RW;
  localparam RETIRE_W = BW + FW + RW + 2;
  localparam ORDER_DEPTH = 4;
  localparam ORDER_W = 2;
  localparam [ORDER_W:0] ORDER_FULL = ORDER_DEPTH;
  localparam [BEAM_COUNT_W-1:0] ONE = 1;

  localparam KIND_DATA = 1'b0;
  localparam KIND_TAG = 1'b1;
  localparam [1:0] SHIFT_ONE = 2'd1;
  localparam [1:0] SHIFT_MORE = 2'd2;

  input wire clk;
  input wire rst_n;

  input wire [VRB_EPOCH_W-1:0] regs_epoch;
  input wire [VRB_F_W-1:0] regs_f;
  input wire [63:0] regs_data_base;
  input wire [63:0] regs_tag_base;

  input wire [VRB_BEAMS-1:0] in_beam_live;
  input wire [VRB_BEAMS*FW-1:0] in_beam_newest;
  input wire [VRB_BEAMS*FW-1:0] in_beam_closed;
  input wire [VRB_BEAMS*RW-1:0] in_beam_restarts;
  input wire [VRB_BEAMS*FW-1:0] in_beam_prev;
  input wire [VRB_BEAMS-1:0] in_beam_span;
  input wire [VRB_BEAMS-1:0] in_hdr_fresh;

  input wire in_acc_valid;
  input wire [BW-1:0] in_acc_beam;
  input wire in_acc_fresh;
  input wire [1:0] in_acc_shift;
  input wire in_acc_keep;
  input wire in_acc_class;

  input wire in_drop_valid;
  input wire [BW-1:0] in_drop_beam;
  input wire in_drop_class;

  input wire in_pkt_valid;
  output wire wr_pkt_ready;
  input wire [BW-1:0] in_pkt_beam;
  input wire [CW-1:0] in_pkt_channel;
  input wire [FW-1:0] in_pkt_frame;
  input wire [RW-1:0] in_pkt_restarts;
  input wire in_pkt_class;
  input wire in_pkt_span;

  input wire in_beat_valid;
  output wire wr_beat_ready;
  input wire [127:0] in_beat_data;
  input wire in_beat_last;

  output wire [AXI_ID_W-1:0] m_axi_awid;
  output wire [VRB_AXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [VRB_AXI_DATA_W-1:0] m_axi_wdata;
  output wire [15:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  // One ID is used, and only bit 1 of the response tells an error
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  output wire [VRB_BEAMS-1:0] wr_beam_landed_valid;
  output wire [VRB_BEAMS*FW-1:0] wr_beam_landed;
  output reg wr_cnt_pkt;
  output reg wr_cnt_err;
  output wire wr_busy;

  function [PTR_W-1:0] ptr_next;
    input [PTR_W-1:0] ptr;
    begin
      ptr_next = ({1'b0, ptr} == LAST_PTR) ? {PTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // Ports open two edges after reset
  reg [1:0] open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 2'b00;
    end else begin
      open_q <= {open_q[0], 1'b1};
    end
  end

  assign m_axi_bready = open_q[1];

  // Ring of packets in flight
  reg [PTR_W-1:0] ring_tail;
  reg [PTR_W-1:0] ring_head;
  reg [COUNT_W-1:0] ring_count;
  reg [PTR_W-1:0] data_resp_ptr;
  reg [DEPTH-1:0] ring_ended;

  // Tag queue: entries whose data burst was OKAY, staged, issued and answered in order
  reg [PTR_W-1:0] tag_entry[0:DEPTH-1];
  reg [PTR_W-1:0] tag_push_ptr;
  reg [PTR_W-1:0] tag_stage_ptr;
  reg [PTR_W-1:0] tag_resp_ptr;
  reg [COUNT_W-1:0] tag_waiting;
  reg tag_staged;
  reg tag_address_ready;
  reg [PTR_W-1:0] tag_staged_entry;

  // Burst order for W and for B
  reg w_order[0:ORDER_DEPTH-1];
  reg [ORDER_W-1:0] w_order_wr;
  reg [ORDER_W-1:0] w_order_rd;
  reg [ORDER_W:0] w_order_count;
  reg [127:0] tag_word[0:ORDER_DEPTH-1];
  reg [ORDER_W-1:0] tag_word_wr;
  reg [ORDER_W-1:0] tag_word_rd;
  reg b_order[0:DEPTH-1];
  reg [PTR_W-1:0] b_order_wr;
  reg [PTR_W-1:0] b_order_rd;

  // Address stage
  reg aw_valid_q;
  reg [63:0] aw_addr_q;
  reg [7:0] aw_len_q;
  // The kind, beam and entry of the offered burst are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg aw_kind_q;
  reg [BW-1:0] aw_beam_q;
  reg [PTR_W-1:0] aw_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [63:0] data_address;
  reg [63:0] data_address_q;
  reg slot_ready;
  reg data_address_ready;
  wire [63:0] tag_address;
  wire [TAG_FIELDS_W-1:0] staged_fields;
  wire [BW-1:0] staged_beam = staged_fields[0+:BW];
  wire [CW-1:0] staged_channel = staged_fields[BW+:CW];
  wire [FW-1:0] staged_frame = staged_fields[BW+CW+:FW];
  wire [RW-1:0] staged_restarts = staged_fields[BW+CW+FW+:RW];

  wire aw_free = !aw_valid_q || m_axi_awready;
  wire order_room = (w_order_count != ORDER_FULL);
  // The bursts that could be offered are decided without m_axi_awready, which arrives late from
  // the port and reaches only the AW register and the pointers. A tag waits for an empty AW
  // register, so it never depends on the handshake.
  wire data_next = open_q[1] && in_pkt_valid && data_address_ready && (ring_count != FULL) &&
      order_room;
  wire tag_next = !data_next && tag_address_ready && order_room;
  wire data_go = aw_free && data_next;
  wire tag_go = !aw_valid_q && tag_next;
  wire stage_go = (tag_waiting != {COUNT_W{1'b0}}) && (!tag_staged || tag_go);

  assign wr_pkt_ready = data_go;

  mfb_vrb_wr_addr #(
      .SHIFT(VRB_PACKET_SHIFT)
  ) u_data_addr (
      .clk         (clk),
      .regs_f      (regs_f),
      .regs_base   (regs_data_base),
      .slot_beam   (in_pkt_beam),
      .slot_frame  (in_pkt_frame[VRB_F_MAX-1:0]),
      .slot_channel(in_pkt_channel),
      .slot_address(data_address)
  );

  mfb_vrb_wr_addr #(
      .SHIFT(4)
  ) u_tag_addr (
      .clk         (clk),
      .regs_f      (regs_f),
      .regs_base   (regs_tag_base),
      .slot_beam   (staged_beam),
      .slot_frame  (staged_frame[VRB_F_MAX-1:0]),
      .slot_channel(staged_channel),
      .slot_address(tag_address)
  );

  // The offered packet's slot position and then its data address are registered before its
  // burst is issued, because the slot sum from the packet FIFO's descriptor missed the clock in
  // the large build. The descriptor holds until it is taken, so the address is good from its
  // third clock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ready <= 1'b0;
      data_address_ready <= 1'b0;
    end else begin
      slot_ready <= in_pkt_valid && !data_go;
      data_address_ready <= slot_ready && in_pkt_valid && !data_go;
    end
  end

  always @(posedge clk) begin
    data_address_q <= data_address;
  end

  // The tag word as the tag table lays it out
  wire [127:0] staged_tag;
  assign staged_tag[VRB_TAG_INDEX_LSB+:64] = {staged_frame, {VRB_SAMPLE_SHIFT{1'b0}}};
  assign staged_tag[VRB_TAG_CHANNEL_LSB+:16] = {{(16 - CW) {1'b0}}, staged_channel};
  assign staged_tag[VRB_TAG_BEAM_LSB+:8] = {{(8 - BW) {1'b0}}, staged_beam};
  assign staged_tag[VRB_TAG_EPOCH_LSB+:VRB_EPOCH_W] = regs_epoch;
  assign staged_tag[VRB_TAG_RESTARTS_LSB+:RW] = staged_restarts;
  assign staged_tag[VRB_TAG_MAGIC_LSB+:16] = VRB_TAG_MAGIC;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= 64'd0;
      aw_len_q   <= 8'd0;
      aw_kind_q  <= KIND_DATA;
      aw_beam_q  <= {BW{1'b0}};
      aw_entry_q <= {PTR_W{1'b0}};
    end else if (data_go) begin
      aw_valid_q <= 1'b1;
      aw_addr_q  <= data_address_q;
      aw_len_q   <= DATA_LEN;
      aw_kind_q  <= KIND_DATA;
      aw_beam_q  <= in_pkt_beam;
      aw_entry_q <= ring_tail;
    end else if (tag_go) begin
      aw_valid_q <= 1'b1;
      aw_addr_q  <= tag_address;
      aw_len_q   <= 8'd0;
      aw_kind_q  <= KIND_TAG;
      aw_beam_q  <= staged_beam;
      aw_entry_q <= tag_staged_entry;
    end else if (m_axi_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign m_axi_awid = {AXI_ID_W{1'b0}};
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awlen = aw_len_q;
  assign m_axi_awsize = VRB_AXI_SIZE_16;
  assign m_axi_awburst = VRB_AXI_BURST_INCR;
  assign m_axi_awvalid = aw_valid_q;

  // W follows the order of the offered bursts
  wire w_head_kind = w_order[w_order_rd];
  wire w_pending = (w_order_count != {(ORDER_W + 1) {1'b0}});
  wire w_data = w_pending && (w_head_kind == KIND_DATA);
  wire w_tag = w_pending && (w_head_kind == KIND_TAG);

  assign m_axi_wvalid  = w_tag || (w_data && in_beat_valid);
  assign m_axi_wdata   = w_tag ? tag_word[tag_word_rd] : in_beat_data;
  assign m_axi_wlast   = w_tag || in_beat_last;
  assign m_axi_wstrb   = 16'hFFFF;
  assign wr_beat_ready = w_data && m_axi_wready;

  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire w_done = w_fire && m_axi_wlast;
  wire order_push = data_go || tag_go;
  wire order_kind = data_next ? KIND_DATA : KIND_TAG;
  // The free entries at the write pointers are written whenever a burst could be offered, and
  // the pointers move only when it is, so the writes do not wait for the handshake
  wire order_write = data_next || tag_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_order_wr <= {ORDER_W{1'b0}};
      w_order_rd <= {ORDER_W{1'b0}};
      w_order_count <= {(ORDER_W + 1) {1'b0}};
      tag_word_wr <= {ORDER_W{1'b0}};
      tag_word_rd <= {ORDER_W{1'b0}};
    end else begin
      if (order_push) begin
        w_order_wr <= w_order_wr + 1'b1;
      end
      if (w_done) begin
        w_order_rd <= w_order_rd + 1'b1;
      end
      w_order_count <= w_order_count + {{ORDER_W{1'b0}}, order_push} - {{ORDER_W{1'b0}}, w_done};
      if (tag_go) begin
        tag_word_wr <= tag_word_wr + 1'b1;
      end
      if (w_fire && w_tag) begin
        tag_word_rd <= tag_word_rd + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (order_write) begin
      w_order[w_order_wr] <= order_kind;
    end
    if (tag_next) begin
      tag_word[tag_word_wr] <= staged_tag;
    end
  end

  // B responses come back in the order the bursts were offered
  wire b_fire = m_axi_bvalid && open_q[1];
  wire b_kind = b_order[b_order_rd];
  wire b_okay = !m_axi_bresp[1];
  wire data_okay = b_fire && (b_kind == KIND_DATA) && b_okay;
  wire data_error = b_fire && (b_kind == KIND_DATA) && !b_okay;
  wire tag_answer = b_fire && (b_kind == KIND_TAG);
  wire [PTR_W-1:0] tag_answer_entry = tag_entry[tag_resp_ptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_order_wr <= {PTR_W{1'b0}};
      b_order_rd <= {PTR_W{1'b0}};
    end else begin
      if (order_push) begin
        b_order_wr <= ptr_next(b_order_wr);
      end
      if (b_fire) begin
        b_order_rd <= ptr_next(b_order_rd);
      end
    end
  end

  always @(posedge clk) begin
    if (order_write) begin
      b_order[b_order_wr] <= order_kind;
    end
    if (data_okay) begin
      tag_entry[tag_push_ptr] <= data_resp_ptr;
    end
  end

  // Ring entries
  wire retire_go = (ring_count != {COUNT_W{1'b0}}) && ring_ended[ring_head];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_tail <= {PTR_W{1'b0}};
      ring_head <= {PTR_W{1'b0}};
      ring_count <= {COUNT_W{1'b0}};
      data_resp_ptr <= {PTR_W{1'b0}};
      ring_ended <= {DEPTH{1'b0}};
      tag_push_ptr <= {PTR_W{1'b0}};
      tag_stage_ptr <= {PTR_W{1'b0}};
      tag_resp_ptr <= {PTR_W{1'b0}};
      tag_waiting <= {COUNT_W{1'b0}};
      tag_staged <= 1'b0;
      tag_address_ready <= 1'b0;
      tag_staged_entry <= {PTR_W{1'b0}};
      wr_cnt_pkt <= 1'b0;
      wr_cnt_err <= 1'b0;
    end else begin
      if (data_next) begin
        ring_ended[ring_tail] <= 1'b0;
      end
      if (data_go) begin
        ring_tail <= ptr_next(ring_tail);
      end
      if (retire_go) begin
        ring_head <= ptr_next(ring_head);
      end
      ring_count <= ring_count + {{(COUNT_W - 1) {1'b0}}, data_go} -
          {{(COUNT_W - 1) {1'b0}}, retire_go};

      if (b_fire && (b_kind == KIND_DATA)) begin
        data_resp_ptr <= ptr_next(data_resp_ptr);
      end
      if (data_error) begin
        ring_ended[data_resp_ptr] <= 1'b1;
      end
      if (tag_answer) begin
        ring_ended[tag_answer_entry] <= 1'b1;
        tag_resp_ptr <= ptr_next(tag_resp_ptr);
      end

      if (data_okay) begin
        tag_push_ptr <= ptr_next(tag_push_ptr);
      end
      if (stage_go) begin
        tag_stage_ptr <= ptr_next(tag_stage_ptr);
        tag_staged_entry <= tag_entry[tag_stage_ptr];
      end
      tag_waiting <= tag_waiting + {{(COUNT_W - 1) {1'b0}}, data_okay} -
          {{(COUNT_W - 1) {1'b0}}, stage_go};
      if (stage_go) begin
        tag_staged <= 1'b1;
      end else if (tag_go) begin
        tag_staged <= 1'b0;
      end
      // The tag address takes a clock from the staged fields
      tag_address_ready <= tag_staged && !tag_go;

      wr_cnt_pkt <= tag_answer && b_okay;
      wr_cnt_err <= b_fire && !b_okay;
    end
  end

  mfb_ram_1r1w #(
      .WIDTH (TAG_FIELDS_W),
      .DEPTH (DEPTH),
      .ADDR_W(PTR_W)
  ) u_tag_ram (
      .clk      (clk),
      .ram_we   (data_next),
      .ram_waddr(ring_tail),
      .ram_wdata({in_pkt_restarts, in_pkt_frame, in_pkt_channel, in_pkt_beam}),
      .ram_re   (stage_go),
      .ram_raddr(tag_entry[tag_stage_ptr]),
      .ram_rdata(staged_fields)
  );

  // Retirement, in packet order
  wire [RETIRE_W-1:0] retire_fields;
  reg retire_r1;
  reg retire_r2;
  reg [BW-1:0] retire_beam_r2;
  reg [FW-1:0] retire_frame_r2;
  reg [RW-1:0] retire_restarts_r2;
  reg retire_span_r2;
  reg [HIGH_W-1:0] retire_high_r2;
  reg [HIGH_W-1:0] retire_high_dec_r2;
  reg [LOW_W-1:0] retire_low_r2;
  reg retire_borrow_r2;

  mfb_ram_1r1w #(
      .WIDTH (RETIRE_W),
      .DEPTH (DEPTH),
      .ADDR_W(PTR_W)
  ) u_retire_ram (
      .clk      (clk),
      .ram_we   (data_next),
      .ram_waddr(ring_tail),
      .ram_wdata({in_pkt_span, in_pkt_class, in_pkt_restarts, in_pkt_frame, in_pkt_beam}),
      .ram_re   (retire_go),
      .ram_raddr(ring_head),
      .ram_rdata(retire_fields)
  );

  wire [BW-1:0] retire_beam_r1 = retire_fields[0+:BW];
  wire [FW-1:0] retire_frame_r1 = retire_fields[BW+:FW];
  wire [RW-1:0] retire_restarts_r1 = retire_fields[BW+FW+:RW];
  wire retire_class_r1 = retire_fields[BW+FW+RW];
  wire retire_span_r1 = retire_fields[BW+FW+RW+1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_r1 <= 1'b0;
      retire_r2 <= 1'b0;
    end else begin
      retire_r1 <= retire_go;
      retire_r2 <= retire_r1;
    end
  end

  // The newest frame when the packet was accepted, less two: its own, or the next for a packet of
  // the older open frame
  always @(posedge clk) begin
    if (retire_r1) begin
      retire_beam_r2 <= retire_beam_r1;
      retire_frame_r2 <= retire_frame_r1;
      retire_restarts_r2 <= retire_restarts_r1;
      retire_span_r2 <= retire_span_r1;
      retire_high_r2 <= retire_frame_r1[FW-1:LOW_W];
      retire_high_dec_r2 <= retire_frame_r1[FW-1:LOW_W] - 1'b1;
      {retire_borrow_r2, retire_low_r2} <= {1'b0, retire_frame_r1[LOW_W-1:0]} -
          {{(LOW_W - 1) {1'b0}}, !retire_class_r1, retire_class_r1};
    end
  end

  // The subtraction from the RAM's read data is split in halves, and the upper half is picked
  // by the borrow in the next clock
  wire [FW-1:0] retire_landed_r2 = {
    retire_borrow_r2 ? retire_high_dec_r2 : retire_high_r2, retire_low_r2
  };

  // Landed frame of every beam
  wire [VRB_BEAMS-1:0] beam_fresh;

  genvar beam;
  generate
    for (beam = 0; beam < VRB_BEAMS; beam = beam + 1) begin : g_beam
      localparam [BW-1:0] BEAM_ID = beam;

      // Packets not yet ended, by frame: the newest, the one before, older ones, and ones
      // accepted before the beam last started afresh
      reg [BEAM_COUNT_W-1:0] count_newest;
      reg [BEAM_COUNT_W-1:0] count_prev;
      reg [BEAM_COUNT_W-1:0] count_older;
      reg [BEAM_COUNT_W-1:0] count_stale;
      reg landed_valid;
      reg [FW-1:0] landed;

      wire acc_here = in_acc_valid && (in_acc_beam == BEAM_ID);
      wire drop_here = in_drop_valid && (in_drop_beam == BEAM_ID);
      wire retire_here = retire_r2 && (retire_beam_r2 == BEAM_ID);
      // Every beam compares the retiring packet with its own frame state, which keeps the beam
      // multiplexer off the path into the counts
      wire retire_current = retire_restarts_r2 == in_beam_restarts[beam*RW+:RW];
      wire retire_is_newest = retire_frame_r2 == in_beam_newest[beam*FW+:FW];
      wire retire_is_prev = retire_frame_r2 == in_beam_prev[beam*FW+:FW];
      wire [FW-1:0] closed = in_beam_closed[beam*FW+:FW];

      assign beam_fresh[beam] = acc_here && in_acc_fresh;

      reg [BEAM_COUNT_W-1:0] newest_next;
      reg [BEAM_COUNT_W-1:0] prev_next;
      reg [BEAM_COUNT_W-1:0] older_next;
      reg [BEAM_COUNT_W-1:0] stale_next;

      // A drop is counted against the frame state it was accepted under, before this clock's
      // header, and a retirement against the state after it.
      always @(*) begin
        newest_next = count_newest - {{(BEAM_COUNT_W - 1) {1'b0}}, drop_here && !in_drop_class};
        prev_next   = count_prev - {{(BEAM_COUNT_W - 1) {1'b0}}, drop_here && in_drop_class};
        older_next  = count_older;
        stale_next  = count_stale;
        if (acc_here) begin
          if (in_acc_fresh) begin
            stale_next  = stale_next + newest_next + prev_next + older_next;
            newest_next = {BEAM_COUNT_W{1'b0}};
            prev_next   = {BEAM_COUNT_W{1'b0}};
            older_next  = {BEAM_COUNT_W{1'b0}};
          end else if (in_acc_shift == SHIFT_ONE) begin
            older_next  = older_next + prev_next;
            prev_next   = newest_next;
            newest_next = {BEAM_COUNT_W{1'b0}};
          end else if (in_acc_shift == SHIFT_MORE) begin
            older_next  = older_next + prev_next + newest_next;
            prev_next   = {BEAM_COUNT_W{1'b0}};
            newest_next = {BEAM_COUNT_W{1'b0}};
          end
          if (in_acc_keep && in_acc_class) begin
            prev_next = prev_next + ONE;
          end else if (in_acc_keep) begin
            newest_next = newest_next + ONE;
          end
        end
        if (retire_here) begin
          if (!retire_current) begin
            stale_next = stale_next - ONE;
          end else if (retire_is_newest) begin
            newest_next = newest_next - ONE;
          end else if (retire_is_prev) begin
            prev_next = prev_next - ONE;
          end else begin
            older_next = older_next - ONE;
          end
        end
      end

      // The counts after this clock are against the frame state of this clock
      wire waits_open_only = (older_next == {BEAM_COUNT_W{1'b0}}) && (stale_next == {BEAM_COUNT_W{1'b0}});
      wire by_counts = waits_open_only && in_beam_live[beam] && in_beam_span[beam];
      // Both upper halves are compared with the landed frame, in halves, and the borrow picks
      // one of the results, so the borrow's fan-out stays off the compare chains
      wire [HIGH_W-1:0] landed_high = landed[FW-1:LOW_W];
      wire low_above = retire_low_r2 > landed[LOW_W-1:0];
      wire plain_above = (retire_high_r2 > landed_high) ||
          ((retire_high_r2 == landed_high) && low_above);
      wire less_above = (retire_high_dec_r2 > landed_high) ||
          ((retire_high_dec_r2 == landed_high) && low_above);
      wire retire_above = retire_borrow_r2 ? less_above : plain_above;
      wire by_retire = retire_here && retire_current && retire_span_r2 &&
          (!landed_valid || retire_above);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_newest <= {BEAM_COUNT_W{1'b0}};
          count_prev <= {BEAM_COUNT_W{1'b0}};
          count_older <= {BEAM_COUNT_W{1'b0}};
          count_stale <= {BEAM_COUNT_W{1'b0}};
          landed_valid <= 1'b0;
          landed <= {FW{1'b0}};
        end else begin
          count_newest <= newest_next;
          count_prev   <= prev_next;
          count_older  <= older_next;
          count_stale  <= stale_next;
          if (beam_fresh[beam]) begin
            landed_valid <= 1'b0;
          end else if (by_counts) begin
            landed_valid <= 1'b1;
            landed <= closed;
          end else if (by_retire) begin
            landed_valid <= 1'b1;
            landed <= retire_landed_r2;
          end
        end
      end

      // A fresh start withdraws the landed frame from the edge that accepts its header
      assign wr_beam_landed_valid[beam] = landed_valid && in_beam_live[beam] && !beam_fresh[beam] &&
          !in_hdr_fresh[beam];
      assign wr_beam_landed[beam*FW+:FW] = landed;
    end
  endgenerate

  assign wr_busy = (ring_count != {COUNT_W{1'b0}}) || retire_r1 || retire_r2;

endmodule

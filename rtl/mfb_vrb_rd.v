// Dump reader. Entries from the window walker pass a three-stage check of the read rules, and
// an entry that cannot be decided at the last stage (its frame has not landed, or its reads
// find no room) is checked again from the first, so that a decision never rests on a stale
// frame state. A landed packet takes a slot of the read buffer and sends its tag and data
// reads, and when its last data beat is in we test the rules again before its state is known.
// Items leave in visiting order from a queue of decided entries, data beats straight from the
// read buffer, so the R channel never waits and the dump stream only slows the reads.
module mfb_vrb_rd #(
    parameter AXI_ID_W = 4
) (
    clk,
    rst_n,
    regs_enable,
    regs_epoch,
    regs_f,
    regs_data_base,
    regs_tag_base,
    regs_wait_limit,
    in_beam_live,
    in_beam_newest,
    in_beam_start,
    in_beam_restarts,
    wr_beam_landed_valid,
    wr_beam_landed,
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
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    rd_busy,
    rd_waiting,
    rd_cnt_rd_err
);

  `include "mfb_vrb_defs.vh"

  localparam FW = VRB_FRAME_W;
  localparam BEATS = VRB_DATA_BEATS;
  localparam DATA_INDEX_W = $clog2(BEATS);
  localparam SLOTS = VRB_RD_PACKETS;
  localparam SLOT_W = $clog2(SLOTS);
  localparam BUF_DEPTH = SLOTS * BEATS;
  localparam BUF_ADDR_W = SLOT_W + DATA_INDEX_W;
  localparam PENDING_DEPTH = 4;
  localparam PENDING_W = 2;
  localparam QUEUE_DEPTH = 2 * SLOTS;
  localparam QUEUE_W = SLOT_W + 1;
  localparam RING_W = VRB_BEAM_W + VRB_F_MAX;
  localparam SLOT_INDEX_W = RING_W + VRB_CHANNEL_W;
  localparam TAG_SHIFT = 4;

  localparam integer LAST_INDEX = BEATS - 1;
  localparam [DATA_INDEX_W-1:0] LAST_DATA = LAST_INDEX[DATA_INDEX_W-1:0];
  localparam [7:0] TAG_LEN = 8'd0;
  localparam [7:0] DATA_LEN = LAST_INDEX[7:0];
  localparam [SLOT_W:0] SLOTS_FULL = SLOTS[SLOT_W:0];
  localparam [PENDING_W:0] PENDING_FULL = PENDING_DEPTH[PENDING_W:0];
  localparam [QUEUE_W:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_W:0];

  input wire clk;
  input wire rst_n;

  // Configuration
  input wire regs_enable;
  input wire [VRB_EPOCH_W-1:0] regs_epoch;
  input wire [VRB_F_W-1:0] regs_f;
  input wire [63:0] regs_data_base;
  input wire [63:0] regs_tag_base;
  input wire [VRB_WAIT_W-1:0] regs_wait_limit;

  // Frame state of every beam
  input wire [VRB_BEAMS-1:0] in_beam_live;
  input wire [VRB_BEAMS*FW-1:0] in_beam_newest;
  input wire [VRB_BEAMS*FW-1:0] in_beam_start;
  input wire [VRB_BEAMS*VRB_RESTARTS_W-1:0] in_beam_restarts;
  input wire [VRB_BEAMS-1:0] wr_beam_landed_valid;
  input wire [VRB_BEAMS*FW-1:0] wr_beam_landed;

  // Windows
  input wire trig_win_valid;
  output wire rd_win_ready;
  input wire trig_win_start;
  input wire [127:0] trig_win_words;
  input wire [63:0] trig_win_ref;
  input wire [VRB_BEAM_W-1:0] trig_win_beam;
  input wire [VRB_CHANNEL_W-1:0] trig_win_channel;
  input wire [FW-1:0] trig_win_frame;
  input wire [VRB_COUNT_W-1:0] trig_win_frames;
  input wire trig_win_cut;
  input wire trig_win_last;

  // Items to the dump stream
  output reg rd_item_valid;
  input wire dump_item_ready;
  output reg [1:0] rd_item_kind;
  output wire [127:0] rd_item_data;
  output wire [63:0] rd_item_ref;
  output wire [63:0] rd_item_index;
  output reg [VRB_CHANNEL_W-1:0] rd_item_channel;
  output reg [VRB_BEAM_W-1:0] rd_item_beam;
  output reg [VRB_STATE_W-1:0] rd_item_state;
  output reg rd_item_cut;

  // Read channels of the memory master
  output wire [AXI_ID_W-1:0] m_axi_arid;
  output reg [VRB_AXI_ADDR_W-1:0] m_axi_araddr;
  output reg [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output reg m_axi_arvalid;
  input wire m_axi_arready;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [VRB_AXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // Status and events
  output wire rd_busy;
  output reg rd_waiting;
  output reg rd_cnt_rd_err;

  reg rd_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_live <= 1'b0;
    end else begin
      rd_live <= 1'b1;
    end
  end

  // Frames below 2^F in the ring
  reg [FW-1:0] ring_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_mask <= {FW{1'b0}};
    end else begin
      ring_mask <= ~({FW{1'b1}} << regs_f);
    end
  end

  // ------------------------------------------------------------------
  // Window walker
  // ------------------------------------------------------------------

  wire walk_valid;
  wire walk_ready;
  wire [1:0] walk_kind;
  wire [VRB_BEAM_W-1:0] walk_beam;
  wire [VRB_CHANNEL_W-1:0] walk_channel;
  wire [FW-1:0] walk_frame;
  wire walk_cut;
  wire [127:0] walk_words;
  wire [63:0] walk_ref;
  wire header_taken;

  mfb_vrb_rd_walk u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .trig_win_valid   (trig_win_valid),
      .rd_win_ready     (rd_win_ready),
      .trig_win_start   (trig_win_start),
      .trig_win_words   (trig_win_words),
      .trig_win_ref     (trig_win_ref),
      .trig_win_beam    (trig_win_beam),
      .trig_win_channel (trig_win_channel),
      .trig_win_frame   (trig_win_frame),
      .trig_win_frames  (trig_win_frames),
      .trig_win_cut     (trig_win_cut),
      .trig_win_last    (trig_win_last),
      .walk_valid       (walk_valid),
      .walk_ready       (walk_ready),
      .walk_kind        (walk_kind),
      .walk_beam        (walk_beam),
      .walk_channel     (walk_channel),
      .walk_frame       (walk_frame),
      .walk_cut         (walk_cut),
      .walk_words       (walk_words),
      .walk_ref         (walk_ref),
      .walk_header_taken(header_taken)
  );

  // ------------------------------------------------------------------
  // Pending entries, kept until the check retires them
  // ------------------------------------------------------------------

  reg [1:0] pending_kind[0:PENDING_DEPTH-1];
  reg [VRB_BEAM_W-1:0] pending_beam[0:PENDING_DEPTH-1];
  reg [VRB_CHANNEL_W-1:0] pending_channel[0:PENDING_DEPTH-1];
  reg [FW-1:0] pending_frame[0:PENDING_DEPTH-1];
  reg pending_cut[0:PENDING_DEPTH-1];
  reg [PENDING_W:0] pending_wr;
  reg [PENDING_W:0] pending_retire;
  reg [PENDING_W:0] pending_issue;

  wire [PENDING_W:0] pending_count = pending_wr - pending_retire;
  assign walk_ready = rd_live && (pending_count != PENDING_FULL);
  wire walk_push = walk_valid && walk_ready;

  always @(posedge clk) begin
    if (walk_push) begin
      pending_kind[pending_wr[PENDING_W-1:0]] <= walk_kind;
      pending_beam[pending_wr[PENDING_W-1:0]] <= walk_beam;
      pending_channel[pending_wr[PENDING_W-1:0]] <= walk_channel;
      pending_frame[pending_wr[PENDING_W-1:0]] <= walk_frame;
      pending_cut[pending_wr[PENDING_W-1:0]] <= walk_cut;
    end
  end

  // ------------------------------------------------------------------
  // Rule check, stage 1: the beam's frame state and the slot index
  // ------------------------------------------------------------------

  wire check_flush;
  wire check_retire;
  // An entry that is not retired enters the first stage again in the same clock
  wire [PENDING_W:0] issue_ptr = check_flush ? pending_retire : pending_issue;
  wire issue = issue_ptr != pending_wr;
  wire [PENDING_W-1:0] issue_at = issue_ptr[PENDING_W-1:0];
  wire [VRB_BEAM_W-1:0] issue_beam = pending_beam[issue_at];

  reg chk_valid_s1;
  reg [1:0] chk_kind_s1;
  reg [VRB_BEAM_W-1:0] chk_beam_s1;
  reg [VRB_CHANNEL_W-1:0] chk_channel_s1;
  reg [FW-1:0] chk_frame_s1;
  reg chk_cut_s1;
  reg [FW-1:0] chk_newest_s1;
  reg [FW-1:0] chk_start_s1;
  reg [FW-1:0] chk_landed_s1;
  reg chk_landed_valid_s1;
  reg chk_live_s1;
  reg [VRB_RESTARTS_W-1:0] chk_restarts_s1;

  always @(posedge clk) begin
    chk_kind_s1 <= pending_kind[issue_at];
    chk_beam_s1 <= issue_beam;
    chk_channel_s1 <= pending_channel[issue_at];
    chk_frame_s1 <= pending_frame[issue_at];
    chk_cut_s1 <= pending_cut[issue_at];
    chk_newest_s1 <= in_beam_newest[issue_beam*FW+:FW];
    chk_start_s1 <= in_beam_start[issue_beam*FW+:FW];
    chk_landed_s1 <= wr_beam_landed[issue_beam*FW+:FW];
    chk_landed_valid_s1 <= wr_beam_landed_valid[issue_beam];
    chk_live_s1 <= in_beam_live[issue_beam];
    chk_restarts_s1 <= in_beam_restarts[issue_beam*VRB_RESTARTS_W+:VRB_RESTARTS_W];
  end

  // Slot (b * 2^F + k mod 2^F) * channels + c, with a power-of-two channel count
  wire [RING_W-1:0] ring_beam = {{(RING_W - VRB_BEAM_W) {1'b0}}, chk_beam_s1} << regs_f;
  wire [RING_W-1:0] ring_frame = chk_frame_s1[RING_W-1:0] & ring_mask[RING_W-1:0];
  wire [SLOT_INDEX_W-1:0] slot_index = {ring_beam | ring_frame, chk_channel_s1};

  // ------------------------------------------------------------------
  // Stage 2: low halves of the tag and data addresses
  // ------------------------------------------------------------------

  reg chk_valid_s2;
  reg [1:0] chk_kind_s2;
  reg [VRB_BEAM_W-1:0] chk_beam_s2;
  reg [VRB_CHANNEL_W-1:0] chk_channel_s2;
  reg [FW-1:0] chk_frame_s2;
  reg chk_cut_s2;
  reg [VRB_RESTARTS_W-1:0] chk_restarts_s2;
  reg [SLOT_INDEX_W-1:0] chk_slot_index_s2;

  always @(posedge clk) begin
    chk_kind_s2 <= chk_kind_s1;
    chk_beam_s2 <= chk_beam_s1;
    chk_channel_s2 <= chk_channel_s1;
    chk_frame_s2 <= chk_frame_s1;
    chk_cut_s2 <= chk_cut_s1;
    chk_restarts_s2 <= chk_restarts_s1;
    chk_slot_index_s2 <= slot_index;
  end

  wire [63:0] tag_offset = {
    {(64 - SLOT_INDEX_W - TAG_SHIFT) {1'b0}}, chk_slot_index_s2, {TAG_SHIFT{1'b0}}
  };
  wire [63:0] data_offset = {
    {(64 - SLOT_INDEX_W - VRB_PACKET_SHIFT) {1'b0}}, chk_slot_index_s2, {VRB_PACKET_SHIFT{1'b0}}
  };

  // ------------------------------------------------------------------
  // Stage 3: rule results, high halves of the addresses, and the decision
  // ------------------------------------------------------------------

  reg chk_valid_s3;
  reg [1:0] chk_kind_s3;
  reg [VRB_BEAM_W-1:0] chk_beam_s3;
  reg [VRB_CHANNEL_W-1:0] chk_channel_s3;
  reg [FW-1:0] chk_frame_s3;
  reg chk_cut_s3;
  reg [VRB_RESTARTS_W-1:0] chk_restarts_s3;
  reg [31:0] tag_lo_s3;
  reg tag_carry_s3;
  reg [31:0] tag_hi_s3;
  reg [31:0] data_lo_s3;
  reg data_carry_s3;
  reg [31:0] data_hi_s3;

  always @(posedge clk) begin
    chk_kind_s3 <= chk_kind_s2;
    chk_beam_s3 <= chk_beam_s2;
    chk_channel_s3 <= chk_channel_s2;
    chk_frame_s3 <= chk_frame_s2;
    chk_cut_s3 <= chk_cut_s2;
    chk_restarts_s3 <= chk_restarts_s2;
    {tag_carry_s3, tag_lo_s3} <= {1'b0, regs_tag_base[31:0]} + {1'b0, tag_offset[31:0]};
    {data_carry_s3, data_lo_s3} <= {1'b0, regs_data_base[31:0]} + {1'b0, data_offset[31:0]};
    tag_hi_s3 <= tag_offset[63:32];
    data_hi_s3 <= data_offset[63:32];
  end

  wire [63:0] tag_addr = {regs_tag_base[63:32] + tag_hi_s3 + {31'd0, tag_carry_s3}, tag_lo_s3};
  wire [63:0] data_addr = {regs_data_base[63:32] + data_hi_s3 + {31'd0, data_carry_s3}, data_lo_s3};

  wire chk_expired_s3;
  wire chk_landed_s3;

  mfb_vrb_rd_rule u_check_rule (
      .clk              (clk),
      .rule_frame       (chk_frame_s1),
      .rule_newest      (chk_newest_s1),
      .rule_start       (chk_start_s1),
      .rule_landed      (chk_landed_s1),
      .rule_landed_valid(chk_landed_valid_s1),
      .rule_live        (chk_live_s1),
      .rule_mask        (ring_mask),
      .rule_expired     (chk_expired_s3),
      .rule_landed_ok   (chk_landed_s3)
  );

  // Wait budget of the dump, counted from the start of its first wait
  reg budget_started;
  reg budget_out;
  reg [VRB_WAIT_W-1:0] budget_elapsed;
  wire budget_spent = budget_elapsed >= regs_wait_limit;

  // Queue and buffer room
  reg [QUEUE_W:0] queue_wr;
  reg [QUEUE_W:0] queue_rd;
  reg [SLOT_W:0] slots_used;
  reg ar_next_valid;
  wire queue_room = (queue_wr - queue_rd) != QUEUE_FULL;
  wire slot_room = slots_used != SLOTS_FULL;

  // Decision on the entry at the last stage
  wire chk_packet = chk_kind_s3 == VRB_KIND_PACKET;
  wire dec_expired = chk_packet && chk_expired_s3;
  wire dec_read = chk_packet && !chk_expired_s3 && chk_landed_s3;
  wire dec_open = chk_packet && !chk_expired_s3 && !chk_landed_s3;
  wire dec_wait = dec_open && regs_enable && !budget_out;
  wire dec_ready = dec_read ? (slot_room && !ar_next_valid) : !dec_wait;
  assign check_retire = chk_valid_s3 && queue_room && dec_ready;
  assign check_flush  = chk_valid_s3 && !check_retire;
  wire read_issue = check_retire && dec_read;
  wire header_retire = check_retire && (chk_kind_s3 == VRB_KIND_HEADER);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_wr <= {(PENDING_W + 1) {1'b0}};
      pending_retire <= {(PENDING_W + 1) {1'b0}};
      pending_issue <= {(PENDING_W + 1) {1'b0}};
      chk_valid_s1 <= 1'b0;
      chk_valid_s2 <= 1'b0;
      chk_valid_s3 <= 1'b0;
      budget_started <= 1'b0;
      budget_out <= 1'b0;
      budget_elapsed <= {VRB_WAIT_W{1'b0}};
      rd_waiting <= 1'b0;
    end else begin
      if (walk_push) begin
        pending_wr <= pending_wr + 1'b1;
      end
      if (check_retire) begin
        pending_retire <= pending_retire + 1'b1;
      end

      // An entry that is not retired goes round again, with the ones behind it
      pending_issue <= issue ? issue_ptr + 1'b1 : issue_ptr;
      chk_valid_s1  <= issue;
      chk_valid_s2  <= chk_valid_s1 && !check_flush;
      chk_valid_s3  <= chk_valid_s2 && !check_flush;

      if (chk_valid_s3) begin
        rd_waiting <= dec_wait;
      end

      if (budget_started && !budget_spent) begin
        budget_elapsed <= budget_elapsed + 1'b1;
      end
      budget_out <= budget_started && budget_spent;
      if (chk_valid_s3 && dec_wait && !budget_started) begin
        budget_started <= 1'b1;
        budget_elapsed <= {VRB_WAIT_W{1'b0}};
      end
      if (header_retire) begin
        budget_started <= 1'b0;
        budget_out <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Read slots and the AR channel
  // ------------------------------------------------------------------

  reg [SLOT_W-1:0] alloc_slot;
  reg [VRB_BEAM_W-1:0] slot_beam[0:SLOTS-1];
  reg [VRB_CHANNEL_W-1:0] slot_channel[0:SLOTS-1];
  reg [FW-1:0] slot_frame[0:SLOTS-1];
  reg [VRB_RESTARTS_W-1:0] slot_restarts[0:SLOTS-1];

  always @(posedge clk) begin
    if (read_issue) begin
      slot_beam[alloc_slot] <= chk_beam_s3;
      slot_channel[alloc_slot] <= chk_channel_s3;
      slot_frame[alloc_slot] <= chk_frame_s3;
      slot_restarts[alloc_slot] <= chk_restarts_s3;
    end
  end

  assign m_axi_arid = {AXI_ID_W{1'b0}};
  assign m_axi_arsize = VRB_AXI_SIZE_16;
  assign m_axi_arburst = VRB_AXI_BURST_INCR;
  wire ar_done = m_axi_arvalid && m_axi_arready;

  // The tag read goes first, then the data read of the same slot. A second pair waits in the
  // next registers, so that a read is decided without looking at ARREADY.
  reg ar_second;
  reg [63:0] ar_data_addr;
  reg [63:0] ar_next_tag;
  reg [63:0] ar_next_data;
  wire ar_pair_done = ar_done && ar_second;
  wire ar_load_now = (!m_axi_arvalid || ar_pair_done) && !ar_next_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      m_axi_araddr <= {VRB_AXI_ADDR_W{1'b0}};
      m_axi_arlen <= TAG_LEN;
      ar_second <= 1'b0;
      ar_data_addr <= 64'd0;
      ar_next_valid <= 1'b0;
      ar_next_tag <= 64'd0;
      ar_next_data <= 64'd0;
    end else begin
      if (ar_done && !ar_second) begin
        m_axi_araddr <= ar_data_addr;
        m_axi_arlen  <= DATA_LEN;
        ar_second    <= 1'b1;
      end
      if (ar_pair_done) begin
        m_axi_arvalid <= ar_next_valid;
        m_axi_araddr <= ar_next_tag;
        m_axi_arlen <= TAG_LEN;
        ar_second <= 1'b0;
        ar_data_addr <= ar_next_data;
        ar_next_valid <= 1'b0;
      end
      if (read_issue) begin
        if (ar_load_now) begin
          m_axi_arvalid <= 1'b1;
          m_axi_araddr <= tag_addr;
          m_axi_arlen <= TAG_LEN;
          ar_second <= 1'b0;
          ar_data_addr <= data_addr;
        end else begin
          ar_next_valid <= 1'b1;
          ar_next_tag   <= tag_addr;
          ar_next_data  <= data_addr;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // R channel: tag beat, then the data beats into the slot's buffer rows
  // ------------------------------------------------------------------

  assign m_axi_rready = rd_live;
  wire r_done = m_axi_rvalid && m_axi_rready;

  reg [SLOT_W-1:0] recv_slot;
  reg recv_in_data;
  reg [DATA_INDEX_W-1:0] recv_index;
  reg recv_burst_err;
  wire recv_err = m_axi_rresp[1];
  wire recv_tag = r_done && !recv_in_data;
  wire recv_data = r_done && recv_in_data;
  wire recv_last = recv_data && (recv_index == LAST_DATA);

  reg [SLOTS-1:0] slot_done;
  reg [SLOTS-1:0] slot_expired;
  reg [SLOTS-1:0] slot_error;
  reg [SLOTS-1:0] slot_mismatch;

  // Tag compare a clock after the tag beat
  reg tag_valid;
  reg [SLOT_W-1:0] tag_slot;
  reg [127:0] tag_word;

  always @(posedge clk) begin
    if (recv_tag) begin
      tag_word <= m_axi_rdata;
      tag_slot <= recv_slot;
    end
  end

  wire [127:0] tag_expected;
  assign tag_expected[VRB_TAG_INDEX_LSB+:64] = {slot_frame[tag_slot], {VRB_SAMPLE_SHIFT{1'b0}}};
  assign tag_expected[VRB_TAG_CHANNEL_LSB+:VRB_PH_CHANNEL_W] = {
    {(VRB_PH_CHANNEL_W - VRB_CHANNEL_W) {1'b0}}, slot_channel[tag_slot]
  };
  assign tag_expected[VRB_TAG_BEAM_LSB+:VRB_PH_BEAM_W] = {
    {(VRB_PH_BEAM_W - VRB_BEAM_W) {1'b0}}, slot_beam[tag_slot]
  };
  assign tag_expected[VRB_TAG_EPOCH_LSB+:VRB_EPOCH_W] = regs_epoch;
  assign tag_expected[VRB_TAG_RESTARTS_LSB+:VRB_RESTARTS_W] = slot_restarts[tag_slot];
  assign tag_expected[VRB_TAG_MAGIC_LSB+:16] = VRB_TAG_MAGIC;

  // Recheck: the frame state is sampled at the edge after the last data beat, which is the
  // state left by every header accepted before that beat.
  reg rck_valid_s0;
  reg [SLOT_W-1:0] rck_slot_s0;
  reg [VRB_BEAM_W-1:0] rck_beam_s0;
  reg rck_valid_s1;
  reg [SLOT_W-1:0] rck_slot_s1;
  reg [FW-1:0] rck_frame_s1;
  reg [FW-1:0] rck_newest_s1;
  reg [FW-1:0] rck_start_s1;
  reg rck_live_s1;
  reg rck_restarted_s1;
  reg rck_valid_s2;
  reg [SLOT_W-1:0] rck_slot_s2;
  reg rck_restarted_s2;
  reg rck_valid_s3;
  reg [SLOT_W-1:0] rck_slot_s3;
  reg rck_restarted_s3;

  always @(posedge clk) begin
    if (recv_last) begin
      rck_slot_s0 <= recv_slot;
      rck_beam_s0 <= slot_beam[recv_slot];
    end
    rck_slot_s1 <= rck_slot_s0;
    rck_frame_s1 <= slot_frame[rck_slot_s0];
    rck_newest_s1 <= in_beam_newest[rck_beam_s0*FW+:FW];
    rck_start_s1 <= in_beam_start[rck_beam_s0*FW+:FW];
    rck_live_s1 <= in_beam_live[rck_beam_s0];
    rck_restarted_s1 <= in_beam_restarts[rck_beam_s0*VRB_RESTARTS_W+:VRB_RESTARTS_W] !=
        slot_restarts[rck_slot_s0];
    rck_slot_s2 <= rck_slot_s1;
    rck_restarted_s2 <= rck_restarted_s1 || !rck_live_s1;
    rck_slot_s3 <= rck_slot_s2;
    rck_restarted_s3 <= rck_restarted_s2;
  end

  wire rck_expired_s3;
  wire rck_landed_unused;

  mfb_vrb_rd_rule u_recheck_rule (
      .clk              (clk),
      .rule_frame       (rck_frame_s1),
      .rule_newest      (rck_newest_s1),
      .rule_start       (rck_start_s1),
      .rule_landed      ({FW{1'b0}}),
      .rule_landed_valid(1'b0),
      .rule_live        (rck_live_s1),
      .rule_mask        (ring_mask),
      .rule_expired     (rck_expired_s3),
      .rule_landed_ok   (rck_landed_unused)
  );

  // ------------------------------------------------------------------
  // Read buffer
  // ------------------------------------------------------------------

  reg [SLOT_W-1:0] out_slot;
  reg out_in_data;
  reg [DATA_INDEX_W-1:0] out_index;
  wire item_data;
  wire [VRB_AXI_DATA_W-1:0] buffer_rdata;

  mfb_ram_1r1w #(
      .WIDTH (VRB_AXI_DATA_W),
      .DEPTH (BUF_DEPTH),
      .ADDR_W(BUF_ADDR_W)
  ) u_buffer (
      .clk      (clk),
      .ram_we   (recv_data),
      .ram_waddr({recv_slot, recv_index}),
      .ram_wdata(m_axi_rdata),
      .ram_re   (item_data),
      .ram_raddr({out_slot, out_index}),
      .ram_rdata(buffer_rdata)
  );

  // ------------------------------------------------------------------
  // Decided entries in visiting order
  // ------------------------------------------------------------------

  reg [1:0] queue_kind[0:QUEUE_DEPTH-1];
  reg queue_read[0:QUEUE_DEPTH-1];
  reg [VRB_STATE_W-1:0] queue_state[0:QUEUE_DEPTH-1];
  reg [VRB_BEAM_W-1:0] queue_beam[0:QUEUE_DEPTH-1];
  reg [VRB_CHANNEL_W-1:0] queue_channel[0:QUEUE_DEPTH-1];
  reg [FW-1:0] queue_frame[0:QUEUE_DEPTH-1];
  reg queue_cut[0:QUEUE_DEPTH-1];

  always @(posedge clk) begin
    if (check_retire) begin
      queue_kind[queue_wr[QUEUE_W-1:0]] <= chk_kind_s3;
      queue_read[queue_wr[QUEUE_W-1:0]] <= dec_read;
      queue_state[queue_wr[QUEUE_W-1:0]] <= dec_expired ? VRB_STATE_EXPIRED : VRB_STATE_UNWRITTEN;
      queue_beam[queue_wr[QUEUE_W-1:0]] <= chk_beam_s3;
      queue_channel[queue_wr[QUEUE_W-1:0]] <= chk_channel_s3;
      queue_frame[queue_wr[QUEUE_W-1:0]] <= chk_frame_s3;
      queue_cut[queue_wr[QUEUE_W-1:0]] <= chk_cut_s3;
    end
  end

  // ------------------------------------------------------------------
  // Items: the head entry's item, then a valid packet's data beats
  // ------------------------------------------------------------------

  reg [FW-1:0] item_frame;
  wire [QUEUE_W-1:0] head = queue_rd[QUEUE_W-1:0];
  wire head_valid = queue_rd != queue_wr;
  wire head_read = queue_read[head];
  wire head_plain = (queue_kind[head] != VRB_KIND_PACKET) || !head_read;
  wire [VRB_STATE_W-1:0] read_state = slot_expired[out_slot] ? VRB_STATE_EXPIRED :
      slot_error[out_slot] ? VRB_STATE_READ_ERROR : slot_mismatch[out_slot] ? VRB_STATE_MISSING :
      VRB_STATE_VALID;
  wire head_ready = head_valid && (head_plain || slot_done[out_slot]);
  wire read_valid = !head_plain && (read_state == VRB_STATE_VALID);

  wire item_load = !rd_item_valid || dump_item_ready;
  assign item_data = item_load && out_in_data;
  wire item_entry = item_load && !out_in_data && head_ready;
  wire data_done = item_data && (out_index == LAST_DATA);
  wire slot_free = data_done || (item_entry && !head_plain && !read_valid);
  wire queue_pop = data_done || (item_entry && !read_valid);
  assign header_taken = rd_item_valid && dump_item_ready && (rd_item_kind == VRB_KIND_HEADER);

  assign rd_item_data = (rd_item_kind == VRB_KIND_DATA) ? buffer_rdata :
      (rd_item_kind == VRB_KIND_HEADER) ? walk_words : 128'd0;
  assign rd_item_ref = (rd_item_kind == VRB_KIND_HEADER) ? walk_ref : 64'd0;
  assign rd_item_index = {item_frame, {VRB_SAMPLE_SHIFT{1'b0}}};

  // Open dumps, from the start item taken to the trailer item taken
  reg [1:0] dumps_open;
  wire dump_opened = trig_win_valid && rd_win_ready && trig_win_start;
  wire dump_closed = rd_item_valid && dump_item_ready && (rd_item_kind == VRB_KIND_TRAILER);
  assign rd_busy = dumps_open != 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_item_valid <= 1'b0;
      rd_item_kind <= VRB_KIND_HEADER;
      rd_item_channel <= {VRB_CHANNEL_W{1'b0}};
      rd_item_beam <= {VRB_BEAM_W{1'b0}};
      rd_item_state <= VRB_STATE_VALID;
      rd_item_cut <= 1'b0;
      item_frame <= {FW{1'b0}};
      out_in_data <= 1'b0;
      out_index <= {DATA_INDEX_W{1'b0}};
      out_slot <= {SLOT_W{1'b0}};
      queue_wr <= {(QUEUE_W + 1) {1'b0}};
      queue_rd <= {(QUEUE_W + 1) {1'b0}};
      alloc_slot <= {SLOT_W{1'b0}};
      slots_used <= {(SLOT_W + 1) {1'b0}};
      recv_slot <= {SLOT_W{1'b0}};
      recv_in_data <= 1'b0;
      recv_index <= {DATA_INDEX_W{1'b0}};
      recv_burst_err <= 1'b0;
      slot_done <= {SLOTS{1'b0}};
      slot_expired <= {SLOTS{1'b0}};
      slot_error <= {SLOTS{1'b0}};
      slot_mismatch <= {SLOTS{1'b0}};
      tag_valid <= 1'b0;
      rck_valid_s0 <= 1'b0;
      rck_valid_s1 <= 1'b0;
      rck_valid_s2 <= 1'b0;
      rck_valid_s3 <= 1'b0;
      rd_cnt_rd_err <= 1'b0;
      dumps_open <= 2'd0;
    end else begin
      if (check_retire) begin
        queue_wr <= queue_wr + 1'b1;
      end

      // Slot taken by a read, cleared for its results
      if (read_issue) begin
        alloc_slot <= alloc_slot + 1'b1;
        slot_done[alloc_slot] <= 1'b0;
        slot_expired[alloc_slot] <= 1'b0;
        slot_error[alloc_slot] <= 1'b0;
        slot_mismatch[alloc_slot] <= 1'b0;
      end
      slots_used <= slots_used + {{SLOT_W{1'b0}}, read_issue} - {{SLOT_W{1'b0}}, slot_free};

      // Responses
      if (recv_tag) begin
        recv_in_data <= 1'b1;
        recv_index   <= {DATA_INDEX_W{1'b0}};
      end
      if (recv_data) begin
        recv_index <= recv_index + 1'b1;
        if (recv_last) begin
          recv_in_data <= 1'b0;
          recv_slot <= recv_slot + 1'b1;
        end
      end
      if (r_done && recv_err) begin
        slot_error[recv_slot] <= 1'b1;
      end
      if (recv_data) begin
        recv_burst_err <= !recv_last && (recv_burst_err || recv_err);
      end
      rd_cnt_rd_err <= (recv_tag && recv_err) || (recv_last && (recv_burst_err || recv_err));

      tag_valid <= recv_tag;
      if (tag_valid) begin
        slot_mismatch[tag_slot] <= tag_word != tag_expected;
      end

      rck_valid_s0 <= recv_last;
      rck_valid_s1 <= rck_valid_s0;
      rck_valid_s2 <= rck_valid_s1;
      rck_valid_s3 <= rck_valid_s2;
      if (rck_valid_s3) begin
        slot_done[rck_slot_s3] <= 1'b1;
        slot_expired[rck_slot_s3] <= rck_expired_s3 || rck_restarted_s3;
      end

      // Item register
      if (item_load) begin
        rd_item_valid <= item_data || item_entry;
      end
      if (item_data) begin
        rd_item_kind <= VRB_KIND_DATA;
        out_index <= out_index + 1'b1;
        if (data_done) begin
          out_in_data <= 1'b0;
        end
      end
      if (item_entry) begin
        rd_item_kind <= queue_kind[head];
        rd_item_state <= head_read ? read_state : queue_state[head];
        rd_item_beam <= queue_beam[head];
        rd_item_channel <= queue_channel[head];
        rd_item_cut <= queue_cut[head];
        item_frame <= queue_frame[head];
        if (read_valid) begin
          out_in_data <= 1'b1;
          out_index   <= {DATA_INDEX_W{1'b0}};
        end
      end
      if (queue_pop) begin
        queue_rd <= queue_rd + 1'b1;
      end
      if (slot_free) begin
        out_slot <= out_slot + 1'b1;
      end

      dumps_open <= dumps_open + {1'b0, dump_opened} - {1'b0, dump_closed};
    end
  end

  // Every read carries ID zero and the burst lengths are known, so the response ID and
  // RLAST are not needed.
  wire unused_inputs = ^{m_axi_rid, m_axi_rlast, m_axi_rresp[0], rck_landed_unused};

endmodule

// No packet is reported valid whose slot was written between its tag read and its last data
// beat. Two channels, two data beats a packet and two reads ahead (the proof's own build sizes),
// F = 2, windows on beam 0, frames below 256, enabled, and a wait limit of four clocks, since
// the enable and the wait only decide between not written and a read. The
// frame state of beam 0 moves as the write half may move it, the memory answers with any
// timing, data and response, and a write to a slot of beam 0 may come at any clock at which
// the frame state allows it.
module mfb_vrb_rd_formal (
    clk,
    rst_n,
    next_live,
    next_newest,
    next_start,
    next_restarts,
    next_landed_valid,
    next_landed,
    trig_win_valid,
    trig_win_start,
    trig_win_channel,
    trig_win_frame,
    trig_win_frames,
    trig_win_cut,
    trig_win_last,
    dump_item_ready,
    m_axi_arready,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rvalid,
    write_valid,
    write_frame,
    write_channel,
    watch
);

`include "mfb_vrb_defs.vh"

  localparam int FW = VRB_FRAME_W;
  localparam int SLOT_BITS = 2 + VRB_CHANNEL_W;
  localparam logic [4:0] F = 5'd2;
  localparam int BURSTS = 2 * VRB_RD_PACKETS;
  localparam logic [FW-1:0] FRAME_LIMIT = FW'(256);
  localparam logic [31:0] WAIT_LIMIT = 32'd4;

  input logic clk;
  input logic rst_n;
  input logic next_live;
  input logic [FW-1:0] next_newest;
  input logic [FW-1:0] next_start;
  input logic [7:0] next_restarts;
  input logic next_landed_valid;
  input logic [FW-1:0] next_landed;
  input logic trig_win_valid;
  input logic trig_win_start;
  input logic [VRB_CHANNEL_W-1:0] trig_win_channel;
  input logic [FW-1:0] trig_win_frame;
  input logic [VRB_COUNT_W-1:0] trig_win_frames;
  input logic trig_win_cut;
  input logic trig_win_last;
  input logic dump_item_ready;
  input logic m_axi_arready;
  input logic [127:0] m_axi_rdata;
  input logic [1:0] m_axi_rresp;
  input logic m_axi_rvalid;
  input logic write_valid;
  input logic [FW-1:0] write_frame;
  input logic [VRB_CHANNEL_W-1:0] write_channel;
  input logic watch;

  // Beam 0 carries every window, and beam 1 never has a packet
  logic live;
  logic [FW-1:0] newest;
  logic [FW-1:0] start;
  logic [7:0] restarts;
  logic landed_valid;
  logic [FW-1:0] landed;

  logic rd_win_ready;
  logic rd_item_valid;
  logic [1:0] rd_item_kind;
  logic [63:0] rd_item_index;
  logic [VRB_CHANNEL_W-1:0] rd_item_channel;
  logic [2:0] rd_item_state;
  logic [63:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic m_axi_rlast;

  mfb_vrb_rd dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_enable         (1'b1),
      .regs_epoch          (16'd0),
      .regs_f              (F),
      .regs_data_base      (64'h0001_0000),
      .regs_tag_base       (64'd0),
      .regs_wait_limit     (WAIT_LIMIT),
      .in_beam_live        ({1'b0, live}),
      .in_beam_newest      ({FW'(0), newest}),
      .in_beam_start       ({FW'(0), start}),
      .in_beam_restarts    ({8'd0, restarts}),
      .wr_beam_landed_valid({1'b0, landed_valid}),
      .wr_beam_landed      ({FW'(0), landed}),
      .trig_win_valid      (trig_win_valid),
      .rd_win_ready        (rd_win_ready),
      .trig_win_start      (trig_win_start),
      .trig_win_words      (128'd0),
      .trig_win_ref        (64'd0),
      .trig_win_beam       (1'b0),
      .trig_win_channel    (trig_win_channel),
      .trig_win_frame      (trig_win_frame),
      .trig_win_frames     (trig_win_frames),
      .trig_win_cut        (trig_win_cut),
      .trig_win_last       (trig_win_last),
      .rd_item_valid       (rd_item_valid),
      .dump_item_ready     (dump_item_ready),
      .rd_item_kind        (rd_item_kind),
      .rd_item_data        (),
      .rd_item_ref         (),
      .rd_item_index       (rd_item_index),
      .rd_item_channel     (rd_item_channel),
      .rd_item_beam        (),
      .rd_item_state       (rd_item_state),
      .rd_item_cut         (),
      .m_axi_arid          (),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (),
      .m_axi_arburst       (),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_rid           (4'd0),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .rd_busy             (),
      .rd_waiting          (),
      .rd_cnt_rd_err       ()
  );

  // Reset once at the start
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb begin
    if (init) assume (!rst_n);
    else assume (rst_n);
  end

  // Frame state: within a generation the start stays, the newest and landed frames only rise and
  // a frame lands two below the newest at most. A restart adds one to the count and starts afresh.
  wire same_generation = next_restarts == restarts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
      newest <= '0;
      start <= '0;
      restarts <= '0;
      landed_valid <= 1'b0;
      landed <= '0;
    end else begin
      live <= next_live;
      newest <= next_newest;
      start <= next_start;
      restarts <= next_restarts;
      landed_valid <= next_landed_valid;
      landed <= next_landed;
    end
  end

  always_comb begin
    assume (next_live || !live);
    assume (next_newest < FRAME_LIMIT && next_start <= next_newest);
    assume (!next_landed_valid || (next_live && next_landed + 2 <= next_newest && next_landed + 1 >= next_start));
    if (!live) begin
      assume (same_generation);
      if (next_live) assume (next_newest == next_start && !next_landed_valid);
    end else if (same_generation) begin
      assume (next_start == start && next_newest >= newest);
      assume (!landed_valid || (next_landed_valid && next_landed >= landed));
    end else begin
      assume (next_restarts == restarts + 8'd1 && next_newest == next_start && !next_landed_valid);
    end
  end

  // A write needs its frame's header shown (start <= frame <= newest), and no frame that has
  // landed is written again
  always_comb begin
    if (write_valid) begin
      assume (live && write_frame >= start && write_frame <= newest);
      assume (!(landed_valid && write_frame <= landed));
    end
  end

  // Windows of one to MAXP frames
  always_comb begin
    assume (trig_win_start || (trig_win_frames != 0 && trig_win_frames <= VRB_MAX_PACKETS));
    assume (trig_win_frame < FRAME_LIMIT);
  end

  // Memory: beats only for accepted reads, RLAST on the last beat of each
  logic [7:0] burst_length[BURSTS];
  logic [4:0] bursts_issued;
  logic [4:0] bursts_done;
  logic [7:0] beat;
  wire ar_done = m_axi_arvalid && m_axi_arready;
  wire r_done = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_issued <= '0;
      bursts_done <= '0;
      beat <= '0;
    end else begin
      if (ar_done) begin
        burst_length[bursts_issued%BURSTS] <= m_axi_arlen;
        bursts_issued <= bursts_issued + 1'b1;
      end
      if (r_done) begin
        beat <= m_axi_rlast ? 8'd0 : beat + 1'b1;
        bursts_done <= bursts_done + m_axi_rlast;
      end
    end
  end

  assign m_axi_rlast = beat == burst_length[bursts_done%BURSTS];

  always_comb begin
    assume (!m_axi_rvalid || bursts_done != bursts_issued);
  end

  // The watched read: a tag read chosen freely, the frame and channel of its packet (reads are
  // issued in the order they were decided), its place among the bursts, and every write to its
  // slot until its last data beat
  localparam int DECIDED = 4;
  logic [FW-1:0] decided_frame[DECIDED];
  logic [VRB_CHANNEL_W-1:0] decided_channel[DECIDED];
  logic [2:0] decided_in;
  logic [2:0] decided_out;
  logic [7:0] allocs;
  logic [7:0] read_items;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_in <= '0;
      decided_out <= '0;
      allocs <= '0;
      read_items <= '0;
    end else begin
      if (dut.read_issue) begin
        decided_frame[decided_in[1:0]] <= dut.chk_frame_s3;
        decided_channel[decided_in[1:0]] <= dut.chk_channel_s3;
        decided_in <= decided_in + 1'b1;
        allocs <= allocs + 1'b1;
      end
      if (ar_done && !dut.ar_second) begin
        decided_out <= decided_out + 1'b1;
      end
      if (dut.item_entry && !dut.head_plain) begin
        read_items <= read_items + 1'b1;
      end
    end
  end

  wire [FW-1:0] alloc_frame = decided_frame[decided_out[1:0]];
  wire [VRB_CHANNEL_W-1:0] alloc_channel = decided_channel[decided_out[1:0]];

  wire tag_read = ar_done && !dut.ar_second;
  logic watching;
  wire watch_now = tag_read && watch && !watching;
  logic watch_done;
  logic watch_hit;
  logic [SLOT_BITS-1:0] watch_slot;
  logic [FW-1:0] watch_frame;
  logic [VRB_CHANNEL_W-1:0] watch_channel;
  logic [4:0] watch_burst;
  logic [7:0] watch_alloc;
  logic watch_loaded;
  logic watch_shown;
  logic watch_checked;

  wire [SLOT_BITS-1:0] tag_slot = m_axi_araddr[4+:SLOT_BITS];
  wire [SLOT_BITS-1:0] write_slot = {write_frame[1:0], write_channel};
  wire watch_last = watching && !watch_done && r_done && m_axi_rlast &&
      bursts_done == watch_burst + 5'd1;
  wire watch_open = watch_now || (watching && !watch_done);
  wire watch_write = write_valid && (write_slot == (watch_now ? tag_slot : watch_slot));
  wire watch_load = watching && dut.item_entry && !dut.head_plain && read_items == watch_alloc;

  // Slots are taken in ring order from reset, so the watched read's slot is its place in that
  // order, and its recheck is the first on that slot after its last data beat
  wire watch_recheck = watch_done && !watch_checked && dut.rck_valid_s3 &&
      dut.rck_slot_s3 == watch_alloc[$clog2(VRB_RD_PACKETS)-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching <= 1'b0;
      watch_done <= 1'b0;
      watch_hit <= 1'b0;
      watch_slot <= '0;
      watch_frame <= '0;
      watch_channel <= '0;
      watch_burst <= '0;
      watch_alloc <= '0;
      watch_loaded <= 1'b0;
      watch_shown <= 1'b0;
      watch_checked <= 1'b0;
    end else begin
      if (watch_now) begin
        watching <= 1'b1;
        watch_slot <= tag_slot;
        watch_frame <= alloc_frame;
        watch_channel <= alloc_channel;
        watch_burst <= bursts_issued;
        watch_alloc <= allocs - 8'(decided_in - decided_out);
      end
      if (watch_last) watch_done <= 1'b1;
      if (watch_open && watch_write) watch_hit <= 1'b1;
      if (watch_load) watch_loaded <= 1'b1;
      watch_shown <= watch_load;
      if (watch_recheck) watch_checked <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      // every tag read belongs to a decided read, at its slot
      if (tag_read) assert (decided_in != decided_out && tag_slot == {alloc_frame[1:0], alloc_channel});
      // its packet item is its own, and it is valid only if nothing wrote its slot meanwhile
      if (watch_shown) begin
        assert (rd_item_valid && rd_item_kind == VRB_KIND_PACKET && rd_item_channel == watch_channel &&
                rd_item_index == {watch_frame, {VRB_SAMPLE_SHIFT{1'b0}}});
        assert (!(rd_item_state == VRB_STATE_VALID && watch_hit));
      end
      if (watch_load) assert (watch_done);
      // the recheck itself expires a read whose slot was written, a few clocks before its item shows
      if (watch_recheck && watch_hit) assert (dut.rck_expired_s3 || dut.rck_restarted_s3);
    end
  end

  // Reachability: a watched packet shows valid, and one whose slot was written shows at all
  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      cover (watch_shown && rd_item_state == VRB_STATE_VALID);
      cover (watch_shown && watch_hit);
    end
  end

endmodule

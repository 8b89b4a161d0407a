// Every start item taken by the reader gives exactly one header item and then one trailer item,
// in order, and a trailer only once its dump's last channel item was taken. The frame state, the
// enable, the wait limit and the dump stream's ready are free at every clock, the memory answers
// each accepted read with any timing and response, and the windows form dumps as the trigger unit
// sends them. Sizes as in the reader's slot reuse proof, F = 2, and to reach more dumps in the
// bound, frames below 16, wait limits below 8, trigger words that differ only in their two low
// bits and data beats of zero (tag beats stay free, so packets can be valid or missing).
module mfb_vrb_rd_items_formal (
    clk,
    rst_n,
    regs_enable,
    regs_wait_limit,
    in_beam_live,
    in_beam_newest,
    in_beam_start,
    in_beam_restarts,
    wr_beam_landed_valid,
    wr_beam_landed,
    trig_win_valid,
    trig_win_start,
    trig_win_words,
    trig_win_channel,
    trig_win_frame,
    trig_win_frames,
    trig_win_cut,
    trig_win_last,
    dump_item_ready,
    m_axi_arready,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rvalid
);

`include "mfb_vrb_defs.vh"

  localparam int FW = VRB_FRAME_W;
  localparam int BURSTS = 2 * VRB_RD_PACKETS;

  input logic clk;
  input logic rst_n;
  input logic regs_enable;
  input logic [VRB_WAIT_W-1:0] regs_wait_limit;
  input logic [VRB_BEAMS-1:0] in_beam_live;
  input logic [VRB_BEAMS*FW-1:0] in_beam_newest;
  input logic [VRB_BEAMS*FW-1:0] in_beam_start;
  input logic [VRB_BEAMS*VRB_RESTARTS_W-1:0] in_beam_restarts;
  input logic [VRB_BEAMS-1:0] wr_beam_landed_valid;
  input logic [VRB_BEAMS*FW-1:0] wr_beam_landed;
  input logic trig_win_valid;
  input logic trig_win_start;
  input logic [127:0] trig_win_words;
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

  logic rd_win_ready;
  logic rd_item_valid;
  logic [1:0] rd_item_kind;
  logic [127:0] rd_item_data;
  logic [7:0] m_axi_arlen;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic m_axi_rlast;
  logic rd_busy;

  mfb_vrb_rd dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_enable         (regs_enable),
      .regs_epoch          (16'd0),
      .regs_f              (5'd2),
      .regs_data_base      (64'h0001_0000),
      .regs_tag_base       (64'd0),
      .regs_wait_limit     (regs_wait_limit),
      .in_beam_live        (in_beam_live),
      .in_beam_newest      (in_beam_newest),
      .in_beam_start       (in_beam_start),
      .in_beam_restarts    (in_beam_restarts),
      .wr_beam_landed_valid(wr_beam_landed_valid),
      .wr_beam_landed      (wr_beam_landed),
      .trig_win_valid      (trig_win_valid),
      .rd_win_ready        (rd_win_ready),
      .trig_win_start      (trig_win_start),
      .trig_win_words      (trig_win_words),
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
      .rd_item_data        (rd_item_data),
      .rd_item_ref         (),
      .rd_item_index       (),
      .rd_item_channel     (),
      .rd_item_beam        (),
      .rd_item_state       (),
      .rd_item_cut         (),
      .m_axi_arid          (),
      .m_axi_araddr        (),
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
      .rd_busy             (rd_busy),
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

  // Reduced values
  localparam logic [FW-1:0] FRAME_LIMIT = FW'(16);
  always_comb begin
    assume (regs_wait_limit < 32'd8);
    assume (trig_win_words[127:2] == '0);
    assume (trig_win_frame < FRAME_LIMIT);
    for (int beam = 0; beam < VRB_BEAMS; beam++) begin
      assume (in_beam_newest[beam*FW+:FW] < FRAME_LIMIT && in_beam_start[beam*FW+:FW] < FRAME_LIMIT &&
              wr_beam_landed[beam*FW+:FW] < FRAME_LIMIT);
    end
  end

  // Windows: held until taken, a start item and then channel items of one to MAXP frames up to
  // the one marked last
  wire win_take = trig_win_valid && rd_win_ready;
  logic win_held;
  logic win_held_start;
  logic win_held_last;
  logic [127:0] win_held_words;
  logic win_in_dump;

  always_ff @(posedge clk) begin
    win_held <= rst_n && trig_win_valid && !rd_win_ready;
    win_held_start <= trig_win_start;
    win_held_last <= trig_win_last;
    win_held_words <= trig_win_words;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) win_in_dump <= 1'b0;
    else if (win_take) win_in_dump <= trig_win_start || !trig_win_last;
  end

  always_comb begin
    if (!init && win_held) begin
      assume (trig_win_valid && trig_win_start == win_held_start && trig_win_last == win_held_last &&
              trig_win_words == win_held_words);
    end
    if (trig_win_valid) begin
      assume (trig_win_start == !win_in_dump);
      assume (trig_win_start || (trig_win_frames != 0 && trig_win_frames <= VRB_MAX_PACKETS));
    end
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
    if (burst_length[bursts_done%BURSTS] != 8'd0) assume (m_axi_rdata == '0);
  end

  // Start items, last channel items, header items and trailer items taken, as counts kept short
  // by their differences
  wire item_take = rd_item_valid && dump_item_ready;
  wire start_take = win_take && trig_win_start;
  wire last_take = win_take && !trig_win_start && trig_win_last;
  wire header_take = item_take && rd_item_kind == VRB_KIND_HEADER;
  wire trailer_take = item_take && rd_item_kind == VRB_KIND_TRAILER;

  logic [1:0] starts_ahead;
  logic [1:0] lasts_ahead;
  logic item_in_dump;
  logic [127:0] start_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_ahead <= '0;
      lasts_ahead <= '0;
      item_in_dump <= 1'b0;
      start_words <= '0;
    end else begin
      starts_ahead <= starts_ahead + 2'(start_take) - 2'(header_take);
      lasts_ahead <= lasts_ahead + 2'(last_take) - 2'(trailer_take);
      if (header_take) item_in_dump <= 1'b1;
      if (trailer_take) item_in_dump <= 1'b0;
      if (start_take) start_words <= trig_win_words;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      // A header only for a start item taken, carrying its words, and only between dumps
      if (header_take) begin
        assert (starts_ahead == 2'd1);
        assert (!item_in_dump);
        assert (rd_item_data == start_words);
      end

      // A trailer only inside a dump whose last channel item was taken. The next dump's channel
      // items may all be taken while this trailer waits on the dump stream.
      if (trailer_take) begin
        assert (item_in_dump);
        assert (lasts_ahead != 2'd0);
      end

      // Packet and data items only inside a dump
      if (item_take && (rd_item_kind == VRB_KIND_PACKET || rd_item_kind == VRB_KIND_DATA)) begin
        assert (item_in_dump);
      end

      // At most one start ahead of its header, and at most two dumps' last channels ahead of
      // their trailers
      assert (starts_ahead <= 2'd1 && lasts_ahead <= 2'd2);

      // Busy from a start item taken until its trailer is taken
      assert (rd_busy == (starts_ahead != 2'd0 || item_in_dump));
    end
  end

  // Reachability: a valid packet's data item is taken, and a second dump's header follows a
  // trailer
  logic [1:0] trailers;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) trailers <= '0;
    else if (trailer_take && trailers != 2'd3) trailers <= trailers + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      cover (item_take && rd_item_kind == VRB_KIND_DATA);
      cover (header_take && trailers == 2'd1);
    end
  end

endmodule

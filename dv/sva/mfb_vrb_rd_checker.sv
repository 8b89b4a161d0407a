// Dump reader checks: handshakes, read bursts, room in the read buffer, visiting order, and no
// valid packet whose slot was reused while it was read
module mfb_vrb_rd_checker #(
    parameter int AXI_ID_W = 4
) (
    clk,
    rst_n,
    regs_f,
    in_beam_live,
    in_beam_newest,
    in_beam_restarts,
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
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    rd_busy,
    rd_waiting,
    rd_cnt_rd_err,
    rd_live,
    read_issue,
    issue_beam,
    issue_channel,
    issue_frame,
    slots_used
);

`include "mfb_vrb_defs.vh"

  localparam int FW = VRB_FRAME_W;
  localparam int SLOTS = VRB_RD_PACKETS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int BEATS = VRB_DATA_BEATS;
  localparam int PAGE_BYTES = 4096;
  localparam int WINDOW_DEPTH = 64;
  localparam int READ_DEPTH = 4 * SLOTS;

  input logic clk;
  input logic rst_n;
  input logic [VRB_F_W-1:0] regs_f;
  input logic [VRB_BEAMS-1:0] in_beam_live;
  input logic [VRB_BEAMS*FW-1:0] in_beam_newest;
  input logic [VRB_BEAMS*VRB_RESTARTS_W-1:0] in_beam_restarts;
  input logic trig_win_valid;
  input logic rd_win_ready;
  input logic trig_win_start;
  input logic [127:0] trig_win_words;
  input logic [63:0] trig_win_ref;
  input logic [VRB_BEAM_W-1:0] trig_win_beam;
  input logic [VRB_CHANNEL_W-1:0] trig_win_channel;
  input logic [FW-1:0] trig_win_frame;
  input logic [VRB_COUNT_W-1:0] trig_win_frames;
  input logic trig_win_cut;
  input logic trig_win_last;
  input logic rd_item_valid;
  input logic dump_item_ready;
  input logic [1:0] rd_item_kind;
  input logic [127:0] rd_item_data;
  input logic [63:0] rd_item_ref;
  input logic [63:0] rd_item_index;
  input logic [VRB_CHANNEL_W-1:0] rd_item_channel;
  input logic [VRB_BEAM_W-1:0] rd_item_beam;
  input logic [VRB_STATE_W-1:0] rd_item_state;
  input logic rd_item_cut;
  input logic [AXI_ID_W-1:0] m_axi_arid;
  input logic [63:0] m_axi_araddr;
  input logic [7:0] m_axi_arlen;
  input logic [2:0] m_axi_arsize;
  input logic [1:0] m_axi_arburst;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic [1:0] m_axi_rresp;
  input logic m_axi_rlast;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic rd_busy;
  input logic rd_waiting;
  input logic rd_cnt_rd_err;
  input logic rd_live;
  input logic read_issue;
  input logic [VRB_BEAM_W-1:0] issue_beam;
  input logic [VRB_CHANNEL_W-1:0] issue_channel;
  input logic [FW-1:0] issue_frame;
  input logic [SLOT_W:0] slots_used;

  // The inputs may toggle at random before the first reset, so nothing is checked until
  // one has been seen.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  wire ar_done = m_axi_arvalid && m_axi_arready;
  wire r_done = m_axi_rvalid && m_axi_rready;
  wire item_taken = rd_item_valid && dump_item_ready;
  wire win_taken = trig_win_valid && rd_win_ready;

  // Handshakes
  assert property (m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid && $stable(m_axi_araddr) && $stable(m_axi_arlen))
  else $error("AR changed before it was taken");

  assert property (rd_item_valid && !dump_item_ready |=>
                   rd_item_valid && $stable(rd_item_kind) && $stable(rd_item_data) &&
                   $stable(rd_item_ref) && $stable(rd_item_index) && $stable(rd_item_channel) &&
                   $stable(rd_item_beam) && $stable(rd_item_state) && $stable(rd_item_cut))
  else $error("dump item changed before it was taken");

  assert property (trig_win_valid && !rd_win_ready |=>
                   trig_win_valid && $stable(trig_win_start) && $stable(trig_win_words) &&
                   $stable(trig_win_ref) && $stable(trig_win_beam) && $stable(trig_win_channel) &&
                   $stable(trig_win_frame) && $stable(trig_win_frames) && $stable(trig_win_cut) &&
                   $stable(trig_win_last))
  else $error("window item changed before it was taken");

  // The R channel is never held back
  assert property (rd_live |-> m_axi_rready)
  else $error("rready low out of reset");

  // Read bursts: a one-beat tag read and then a data read of the same slot, inside one page
  logic ar_data_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_data_next <= 1'b0;
    end else if (ar_done) begin
      ar_data_next <= !ar_data_next;
    end
  end

  assert property (m_axi_arvalid |-> m_axi_arid == '0 && m_axi_arsize == VRB_AXI_SIZE_16 &&
                   m_axi_arburst == VRB_AXI_BURST_INCR && m_axi_araddr[3:0] == 4'd0 &&
                   (m_axi_araddr % PAGE_BYTES) + (int'(m_axi_arlen) + 1) * 16 <= PAGE_BYTES)
  else $error("read burst shape wrong at 0x%h", m_axi_araddr);

  assert property (m_axi_arvalid |-> m_axi_arlen == (ar_data_next ? 8'(BEATS - 1) : 8'd0))
  else $error("read burst of %0d beats out of turn", m_axi_arlen + 1);

  // Reads in flight and the read buffer
  int unsigned packets_open;
  int unsigned burst_lengths[READ_DEPTH];
  int unsigned bursts_issued;
  int unsigned bursts_done;
  int unsigned beat_in_burst;
  logic burst_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packets_open <= 0;
      bursts_issued <= 0;
      bursts_done <= 0;
      beat_in_burst <= 0;
      burst_error <= 1'b0;
    end else if (reset_seen) begin
      packets_open <= packets_open + (ar_done && !ar_data_next) -
          (r_done && m_axi_rlast && burst_lengths[bursts_done%READ_DEPTH] != 0);
      if (ar_done) begin
        burst_lengths[bursts_issued%READ_DEPTH] <= m_axi_arlen;
        bursts_issued <= bursts_issued + 1;
      end
      if (r_done) begin
        assert (bursts_done != bursts_issued)
        else $error("read beat with no burst open");
        assert (m_axi_rlast == (beat_in_burst == burst_lengths[bursts_done%READ_DEPTH]))
        else $error("rlast on beat %0d of a burst of %0d", beat_in_burst,
                    burst_lengths[bursts_done%READ_DEPTH] + 1);
        beat_in_burst <= m_axi_rlast ? 0 : beat_in_burst + 1;
        bursts_done <= bursts_done + m_axi_rlast;
        burst_error <= !m_axi_rlast && (burst_error || m_axi_rresp[1]);
      end
    end
  end

  assert property (packets_open <= SLOTS)
  else $error("%0d packets read at once", packets_open);

  assert property (slots_used <= SLOTS)
  else $error("read buffer holds %0d packets", slots_used);

  assert property (read_issue |-> slots_used < SLOTS)
  else $error("read issued with the read buffer full");

  // One error count per burst that had an error beat, a clock after its last beat
  assert property (##1 rd_cnt_rd_err == $past(r_done && m_axi_rlast && (burst_error || m_axi_rresp[1])))
  else $error("read error count disagrees with the responses");

  // Busy and waiting
  assert property (win_taken && trig_win_start |=> rd_busy)
  else $error("dump started without busy");

  assert property (rd_item_valid || rd_waiting |-> rd_busy)
  else $error("item or wait while not busy");

  // ------------------------------------------------------------------
  // Visiting order: the items follow the accepted window items exactly
  // ------------------------------------------------------------------

  logic window_start[WINDOW_DEPTH];
  logic [VRB_BEAM_W-1:0] window_beam[WINDOW_DEPTH];
  logic [VRB_CHANNEL_W-1:0] window_channel[WINDOW_DEPTH];
  logic [FW-1:0] window_frame[WINDOW_DEPTH];
  int unsigned window_frames[WINDOW_DEPTH];
  logic window_last[WINDOW_DEPTH];
  logic window_cut[WINDOW_DEPTH];
  logic [127:0] window_words[WINDOW_DEPTH];
  logic [63:0] window_ref[WINDOW_DEPTH];
  int unsigned windows_in;
  int unsigned windows_out;
  int unsigned frame_offset;
  int unsigned data_left;
  logic trailer_due;
  logic dump_cut;
  logic [VRB_BEAM_W-1:0] dump_beam;

  int unsigned at;
  assign at = windows_out % WINDOW_DEPTH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      windows_in <= 0;
      windows_out <= 0;
      frame_offset <= 0;
      data_left <= 0;
      trailer_due <= 1'b0;
      dump_cut <= 1'b0;
    end else if (reset_seen) begin
      if (win_taken) begin
        window_start[windows_in%WINDOW_DEPTH] <= trig_win_start;
        window_beam[windows_in%WINDOW_DEPTH] <= trig_win_beam;
        window_channel[windows_in%WINDOW_DEPTH] <= trig_win_channel;
        window_frame[windows_in%WINDOW_DEPTH] <= trig_win_frame;
        window_frames[windows_in%WINDOW_DEPTH] <= trig_win_frames;
        window_last[windows_in%WINDOW_DEPTH] <= trig_win_last;
        window_cut[windows_in%WINDOW_DEPTH] <= trig_win_cut;
        window_words[windows_in%WINDOW_DEPTH] <= trig_win_words;
        window_ref[windows_in%WINDOW_DEPTH] <= trig_win_ref;
        windows_in <= windows_in + 1;
        assert (windows_in - windows_out < WINDOW_DEPTH)
        else $error("checker window list overflows");
        assert (trig_win_start || (trig_win_frames >= 1 && trig_win_frames <= VRB_MAX_PACKETS))
        else $error("window of %0d frames", trig_win_frames);
      end

      if (item_taken) begin
        if (data_left != 0) begin
          assert (rd_item_kind == VRB_KIND_DATA)
          else $error("data item missing after a valid packet");
          data_left <= data_left - 1;
        end else if (trailer_due) begin
          assert (rd_item_kind == VRB_KIND_TRAILER && rd_item_cut == dump_cut)
          else $error("trailer missing or with the wrong cut flag");
          trailer_due <= 1'b0;
        end else if (windows_out == windows_in) begin
          assert (0)
          else $error("item of kind %0d with no window for it", rd_item_kind);
        end else if (window_start[at]) begin
          assert (rd_item_kind == VRB_KIND_HEADER && rd_item_data == window_words[at] &&
                  rd_item_ref == window_ref[at])
          else $error("header item missing or with the wrong trigger");
          dump_beam <= window_beam[at];
          dump_cut <= 1'b0;
          windows_out <= windows_out + 1;
        end else begin
          assert (rd_item_kind == VRB_KIND_PACKET && rd_item_beam == dump_beam &&
                  rd_item_channel == window_channel[at] &&
                  rd_item_index == {window_frame[at] + FW'(frame_offset), {VRB_SAMPLE_SHIFT{1'b0}}})
          else $error("packet item out of visiting order: channel %0d index 0x%h", rd_item_channel,
                      rd_item_index);
          assert (rd_item_state <= VRB_STATE_READ_ERROR)
          else $error("packet state %0d", rd_item_state);
          data_left <= (rd_item_state == VRB_STATE_VALID) ? BEATS : 0;
          if (frame_offset == 0) begin
            dump_cut <= dump_cut || window_cut[at];
          end
          if (frame_offset + 1 == window_frames[at]) begin
            frame_offset <= 0;
            windows_out <= windows_out + 1;
            trailer_due <= window_last[at];
          end else begin
            frame_offset <= frame_offset + 1;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // One header and then one trailer for every start item, as proved on the reader alone
  // (dv/formal/mfb_vrb_rd_items_formal.sv)
  // ------------------------------------------------------------------

  wire start_taken = win_taken && trig_win_start;
  wire last_taken = win_taken && !trig_win_start && trig_win_last;
  wire header_taken = item_taken && rd_item_kind == VRB_KIND_HEADER;
  wire trailer_taken = item_taken && rd_item_kind == VRB_KIND_TRAILER;
  logic [1:0] starts_ahead;
  logic [1:0] lasts_ahead;
  logic item_in_dump;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_ahead <= '0;
      lasts_ahead <= '0;
      item_in_dump <= 1'b0;
    end else if (reset_seen) begin
      starts_ahead <= starts_ahead + 2'(start_taken) - 2'(header_taken);
      lasts_ahead <= lasts_ahead + 2'(last_taken) - 2'(trailer_taken);
      if (header_taken) item_in_dump <= 1'b1;
      if (trailer_taken) item_in_dump <= 1'b0;
    end
  end

  assert property (header_taken |-> starts_ahead == 2'd1 && !item_in_dump)
  else $error("header item with no start item ahead of it, or inside a dump");

  assert property (trailer_taken |-> item_in_dump && lasts_ahead != 2'd0)
  else $error("trailer item outside a dump or before its last channel item");

  assert property (item_taken && (rd_item_kind == VRB_KIND_PACKET || rd_item_kind == VRB_KIND_DATA) |->
                   item_in_dump)
  else $error("packet or data item outside a dump");

  assert property (starts_ahead <= 2'd1 && lasts_ahead <= 2'd2)
  else $error("%0d start and %0d last channel items ahead of their items", starts_ahead, lasts_ahead);

  assert property (rd_busy == (starts_ahead != 2'd0 || item_in_dump))
  else $error("busy disagrees with the open dumps");

  // ------------------------------------------------------------------
  // No valid packet whose slot was reused while it was read. A header that reuses the slot of
  // frame k shows in the frame state before any write to the slot, as N >= k + 2^F or as a new
  // restart count, so the frame state from the tag read's issue up to the clock after the last
  // data beat stands for every write that could reach the read.
  // ------------------------------------------------------------------

  logic [VRB_BEAM_W-1:0] read_beam[READ_DEPTH];
  logic [VRB_CHANNEL_W-1:0] read_channel[READ_DEPTH];
  logic [FW-1:0] read_frame[READ_DEPTH];
  logic [VRB_RESTARTS_W-1:0] read_restarts[READ_DEPTH];
  logic read_reused[READ_DEPTH];
  logic read_closed[READ_DEPTH];
  int unsigned reads_allocated;
  int unsigned reads_issued;
  int unsigned reads_returned;
  int unsigned reads_reported;
  logic last_beat_seen;

  function automatic logic slot_reused(logic [VRB_BEAM_W-1:0] beam, logic [FW-1:0] frame,
                                       logic [VRB_RESTARTS_W-1:0] restarts);
    logic [FW-1:0] newest;
    newest = in_beam_newest[beam*FW+:FW];
    return !in_beam_live[beam] ||
        in_beam_restarts[beam*VRB_RESTARTS_W+:VRB_RESTARTS_W] != restarts ||
        (newest >= frame && newest - frame >= (FW'(1) << regs_f));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_allocated <= 0;
      reads_issued <= 0;
      reads_returned <= 0;
      reads_reported <= 0;
      last_beat_seen <= 1'b0;
    end else if (reset_seen) begin
      if (read_issue) begin
        read_beam[reads_allocated%READ_DEPTH] <= issue_beam;
        read_channel[reads_allocated%READ_DEPTH] <= issue_channel;
        read_frame[reads_allocated%READ_DEPTH] <= issue_frame;
        reads_allocated <= reads_allocated + 1;
      end

      // Every read in flight, up to and including the sample after its last beat
      for (int n = 0; n < READ_DEPTH; n++) begin
        if (n < reads_issued - reads_reported) begin
          automatic int unsigned index = (reads_reported + n) % READ_DEPTH;
          if (!read_closed[index] && slot_reused(read_beam[index], read_frame[index],
                                                 read_restarts[index])) begin
            read_reused[index] <= 1'b1;
          end
        end
      end
      if (last_beat_seen) begin
        read_closed[(reads_returned-1)%READ_DEPTH] <= 1'b1;
      end

      if (ar_done && !ar_data_next) begin
        read_restarts[reads_issued%READ_DEPTH] <=
            in_beam_restarts[read_beam[reads_issued%READ_DEPTH]*VRB_RESTARTS_W+:VRB_RESTARTS_W];
        read_reused[reads_issued%READ_DEPTH] <= 1'b0;
        read_closed[reads_issued%READ_DEPTH] <= 1'b0;
        reads_issued <= reads_issued + 1;
      end
      last_beat_seen <= r_done && m_axi_rlast && burst_lengths[bursts_done%READ_DEPTH] != 0;
      if (r_done && m_axi_rlast && burst_lengths[bursts_done%READ_DEPTH] != 0) begin
        reads_returned <= reads_returned + 1;
      end

      if (report_read) begin
        reads_reported <= reads_reported + 1;
      end
    end
  end

  int unsigned head;
  assign head = reads_reported % READ_DEPTH;
  wire report_read = item_taken && rd_item_kind == VRB_KIND_PACKET &&
      reads_reported != reads_returned && rd_item_beam == read_beam[head] &&
      rd_item_channel == read_channel[head] &&
      rd_item_index == {read_frame[head], {VRB_SAMPLE_SHIFT{1'b0}}};

  assert property (report_read && rd_item_state == VRB_STATE_VALID |-> !read_reused[head])
  else $error("valid packet of frame 0x%h whose slot was reused while it was read", read_frame[head]);

  // A slot is free again once its last item is loaded, so the item register may hold one more
  assert property (reads_allocated - reads_reported <= SLOTS + 1)
  else $error("%0d reads allocated and not reported", reads_allocated - reads_reported);

  // Nothing is offered or taken while in reset. The check samples on the falling edge once
  // the reset has been low at a rising edge, so that it has reached every flop.
  logic reset_held;
  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  always @(negedge clk) begin
    if (!rst_n && reset_held) begin
      assert (!m_axi_arvalid && !m_axi_rready && !rd_item_valid && !rd_win_ready && !rd_busy)
      else $error("reader handshakes during reset");
    end
  end

endmodule

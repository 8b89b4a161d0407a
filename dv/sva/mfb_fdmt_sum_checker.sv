// Second-stage checks: read bursts and the R channel, cache writes against reads, the registered
// output ports against the state they stand for, the output's handshake and block framing, the
// read-after-write rule against the turn unit's written-through index, and the ring guard (no trial
// starts on a window whose ring positions were written again while it was fetched)
module mfb_fdmt_sum_checker #(
    parameter int AXI_ID_W = 4
) (
    clk,
    rst_n,
    regs_trials,
    in_new_valid,
    in_new_beam,
    in_new_index,
    in_new_restart,
    turn_wt_valid,
    turn_wt_beam,
    turn_wt_index,
    turn_restart_valid,
    turn_restart_beam,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    sum_valid,
    sum_ready,
    sum_sample,
    sum_first,
    sum_last,
    sum_beam,
    sum_trial,
    sum_index,
    sum_restart,
    sum_idle,
    set_go,
    set_beam,
    set_start,
    set_ready,
    burst_go,
    burst_pos,
    burst_beats,
    alloc_go,
    alloc_buf,
    alloc_zero,
    alloc_start,
    window_done,
    window_done_buf,
    trial_go,
    use_buf,
    track_count,
    cache_we,
    read_valid,
    read_buf,
    buf_done,
    head_present,
    head_cut,
    head_sample,
    head_tag,
    trial_active,
    add_empty,
    fetch_idle
);

`include "mfb_fdmt_defs.vh"

  localparam int BW = FDMT_BEAM_W;
  localparam int IW = FDMT_INDEX_W;
  localparam int S = FDMT_SUBBANDS;
  localparam int SW = FDMT_SUBBAND_W;
  localparam int BUFS = 2 * S;
  localparam int OFFSET_W = FDMT_TRIAL_W + 1;
  localparam int POSW = ((FDMT_BLOCK_W > OFFSET_W) ? FDMT_BLOCK_W : OFFSET_W) + 1;
  localparam int WBW = POSW - 3;
  localparam int POS_W = FDMT_RING_W - 3;
  localparam int PAGE_BYTES = 4096;
  localparam int TRACK_DEPTH = 16;

  input logic clk;
  input logic rst_n;
  input logic [FDMT_ACTIVE_TRIALS_W-1:0] regs_trials;
  input logic in_new_valid;
  input logic [BW-1:0] in_new_beam;
  input logic [IW-1:0] in_new_index;
  input logic in_new_restart;
  input logic turn_wt_valid;
  input logic [BW-1:0] turn_wt_beam;
  input logic [IW-1:0] turn_wt_index;
  input logic turn_restart_valid;
  input logic [BW-1:0] turn_restart_beam;
  input logic [AXI_ID_W-1:0] m_axi_arid;
  input logic [63:0] m_axi_araddr;
  input logic [7:0] m_axi_arlen;
  input logic [2:0] m_axi_arsize;
  input logic [1:0] m_axi_arburst;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic m_axi_rlast;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic sum_valid;
  input logic sum_ready;
  input logic [FDMT_OUT_W-1:0] sum_sample;
  input logic sum_first;
  input logic sum_last;
  input logic [BW-1:0] sum_beam;
  input logic [FDMT_OH_TRIAL_W-1:0] sum_trial;
  input logic [IW-1:0] sum_index;
  input logic sum_restart;
  input logic sum_idle;
  input logic set_go;
  input logic [BW-1:0] set_beam;
  input logic [IW-1:0] set_start;
  input logic set_ready;
  input logic burst_go;
  input logic [POS_W-1:0] burst_pos;
  input logic [4:0] burst_beats;
  input logic alloc_go;
  input logic [SW:0] alloc_buf;
  input logic alloc_zero;
  input logic [WBW-1:0] alloc_start;
  input logic window_done;
  input logic [SW:0] window_done_buf;
  input logic trial_go;
  input logic [S-1:0] use_buf;
  input logic [4:0] track_count;
  input logic [BUFS-1:0] cache_we;
  input logic read_valid;
  input logic [S-1:0] read_buf;
  input logic [BUFS-1:0] buf_done;
  input logic head_present;
  input logic head_cut;
  input logic [FDMT_OUT_W-1:0] head_sample;
  input logic [FDMT_ACTIVE_TRIALS_W+2:1] head_tag;
  input logic trial_active;
  input logic add_empty;
  input logic fetch_idle;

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
  wire sample_taken = sum_valid && sum_ready;

  logic [1:0] since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 2'd0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
  end

  assert property (since_reset < 2'd2 |-> !m_axi_arvalid && !m_axi_rready && !sum_valid)
  else $error("a port opened within two clocks of reset");

  // Handshakes
  assert property (m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid && $stable(m_axi_araddr) && $stable(m_axi_arlen))
  else $error("AR changed before it was taken");

  assert property (sum_valid && !sum_ready |=>
                   sum_valid && $stable(sum_sample) && $stable(sum_first) && $stable(sum_last) &&
                   $stable(sum_beam) && $stable(sum_trial) && $stable(sum_index) && $stable(sum_restart))
  else $error("sample changed before it was taken");

  // Read bursts of 1 to 16 beats inside a 4 KB page, and R never held back
  assert property (m_axi_arvalid |-> m_axi_arid == '0 && m_axi_arsize == FDMT_AXI_SIZE_16 &&
                   m_axi_arburst == FDMT_AXI_BURST_INCR && m_axi_araddr[3:0] == 4'd0 && m_axi_arlen < 8'd16 &&
                   (m_axi_araddr % PAGE_BYTES) + (int'(m_axi_arlen) + 1) * 16 <= PAGE_BYTES)
  else $error("read burst shape wrong at 0x%h", m_axi_araddr);

  assert property (since_reset >= 2'd2 |-> m_axi_rready)
  else $error("R held back");

  assert property (track_count <= TRACK_DEPTH)
  else $error("more than %0d read bursts in flight", TRACK_DEPTH);

  assert property (r_done |-> track_count != 0)
  else $error("read beat with no burst in flight");

  // A registered R beat is written only into a buffer still loading, and never into the buffer that
  // the adder reads in the same clock
  generate
    for (genvar buffer = 0; buffer < BUFS; buffer++) begin : g_cache
      assert property (cache_we[buffer] |-> !buf_done[buffer])
      else $error("cache write into done buffer %0d", buffer);

      assert property (!(cache_we[buffer] && read_valid && read_buf[buffer/2] == 1'(buffer % 2)))
      else $error("cache buffer %0d written and read in one clock", buffer);
    end
  endgenerate

  // The output's flops hold what the FIFO head and the units' state give in the same clock
  assert property (sum_valid == (head_present && !head_cut))
  else $error("sum_valid differs from the FIFO head");

  assert property (head_present |-> sum_sample == head_sample && sum_first == head_tag[1] &&
                   sum_last == head_tag[2] && sum_trial == head_tag[FDMT_OH_TRIAL_W+2:3])
  else $error("output sample differs from the FIFO head");

  assert property (sum_idle == (!trial_active && add_empty && fetch_idle))
  else $error("sum_idle differs from the units' state");

  // Blocks: T samples from first to last, trials in order within a set of one beam
  int unsigned in_block;
  logic block_open;
  logic [BW-1:0] block_beam;
  logic [FDMT_OH_TRIAL_W-1:0] block_trial;
  logic [IW-1:0] block_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block <= 0;
      block_open <= 1'b0;
      block_beam <= '0;
      block_trial <= '0;
      block_index <= '0;
    end else if (reset_seen && sample_taken) begin
      if (sum_first) begin
        assert (!block_open)
        else $error("block began inside another");
        assert (sum_index % FDMT_BLOCK == 0)
        else $error("block index %0d not a multiple of T", sum_index);
        // A set begins at trial 0, and each later trial follows the one before in the same set
        if (sum_trial != '0) begin
          assert (sum_beam == block_beam && sum_index == block_index && sum_trial == block_trial + 1'b1)
          else $error("beam %0d block %0d trial %0d after beam %0d block %0d trial %0d", sum_beam, sum_index,
                      sum_trial, block_beam, block_index, block_trial);
        end
        block_beam  <= sum_beam;
        block_trial <= sum_trial;
        block_index <= sum_index;
      end else begin
        assert (block_open)
        else $error("sample outside a block");
      end
      block_open <= !sum_last;
      in_block   <= sum_last ? 0 : (sum_first ? 1 : in_block + 1);
      if (sum_last) begin
        assert ((sum_first ? 0 : in_block) == FDMT_BLOCK - 1)
        else $error("block of %0d samples", in_block + 1);
      end
    end
  end

  assert property (sum_idle |-> !sum_valid && track_count == 0 && !m_axi_arvalid)
  else $error("idle with samples or reads pending");

  assert property (set_go |-> $past(set_ready))
  else $error("block set started while the adder was busy");

  // ------------------------------------------------------------------
  // Read after write
  // ------------------------------------------------------------------

  // Written-through index of every beam as the turn unit reports it, where its current run starts,
  // and where the run before it ended
  logic [IW-1:0] written[FDMT_BEAMS];
  logic [FDMT_BEAMS-1:0] written_valid;
  logic [IW-1:0] earlier[FDMT_BEAMS];
  logic [FDMT_BEAMS-1:0] earlier_valid;
  logic [IW-1:0] run_start[FDMT_BEAMS];
  logic [IW-1:0] restart_index[FDMT_BEAMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid <= '0;
      earlier_valid <= '0;
    end else begin
      if (in_new_valid && in_new_restart) restart_index[in_new_beam] <= in_new_index;
      if (turn_restart_valid) begin
        written_valid[turn_restart_beam] <= 1'b0;
        run_start[turn_restart_beam] <= restart_index[turn_restart_beam];
        if (written_valid[turn_restart_beam]) begin
          earlier_valid[turn_restart_beam] <= 1'b1;
          earlier[turn_restart_beam] <= written[turn_restart_beam];
        end
      end
      if (turn_wt_valid) begin
        written_valid[turn_wt_beam] <= 1'b1;
        written[turn_wt_beam] <= turn_wt_index;
      end
    end
  end

  // The set being fetched, and the first sample of the burst issued this clock
  logic [BW-1:0] fetch_beam;
  logic [IW-1:0] fetch_start;

  always_ff @(posedge clk) begin
    if (set_go) begin
      fetch_beam  <= set_beam;
      fetch_start <= set_start;
    end
  end

  wire [IW-1:0] burst_first = fetch_start + IW'((IW'(burst_pos) * 8 - fetch_start) % FDMT_RING);
  wire [IW-1:0] burst_last = burst_first + IW'(burst_beats) * 8 - 1;
  wire [IW-1:0] span_last = fetch_start + FDMT_BLOCK + IW'(regs_trials) - 2;

  // A set is read only once its whole span is written through in the set's own run: the current
  // run for a set from its start on, or the run before for a set that the restart kept, whose span
  // ends below the new start. The beat holding the span's last spectrum may also hold the next
  // run's first spectra, and the set never uses them.
  wire raw_own = fetch_start >= run_start[fetch_beam] && written_valid[fetch_beam] &&
      span_last <= written[fetch_beam];
  wire raw_kept = span_last < run_start[fetch_beam] && earlier_valid[fetch_beam] &&
      span_last <= earlier[fetch_beam];

  // The burst's position has moved on by the time a message is printed, so messages print the
  // sampled values
  assert property (burst_go |-> raw_own || raw_kept)
  else $error("beam %0d: read of samples %0d to %0d for set %0d, span to %0d, past the written-through index %0d",
              fetch_beam, $sampled(burst_first), $sampled(burst_last), fetch_start, span_last,
              (fetch_start >= run_start[fetch_beam]) ? written[fetch_beam] : earlier[fetch_beam]);

  assert property (burst_go |-> burst_last <= span_last / 8 * 8 + 7)
  else $error("beam %0d: read of samples to %0d past the span of set %0d", fetch_beam, $sampled(burst_last),
              fetch_start);

  // ------------------------------------------------------------------
  // Ring guard
  // ------------------------------------------------------------------

  // A window is written again when its beam admits an index at or above its first sample plus the
  // ring length before its last beat is in. The newest index only rises within a run.
  logic [BUFS-1:0] loading;
  logic [BUFS-1:0] overwritten;
  logic [IW-1:0] window_first[BUFS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading <= '0;
      overwritten <= '0;
    end else begin
      for (int buffer = 0; buffer < BUFS; buffer++) begin
        if (alloc_go && alloc_buf == (SW + 1)'(buffer)) begin
          loading[buffer] <= !alloc_zero;
          overwritten[buffer] <= 1'b0;
          window_first[buffer] <= fetch_start + IW'(alloc_start) * 8;
        end else if (loading[buffer]) begin
          if (in_new_valid && in_new_beam == fetch_beam && !in_new_restart &&
              in_new_index >= window_first[buffer] + FDMT_RING) begin
            overwritten[buffer] <= 1'b1;
          end
          if (window_done && window_done_buf == (SW + 1)'(buffer)) loading[buffer] <= 1'b0;
        end
      end
    end
  end

  // No trial starts on a window written again while it was fetched
  generate
    for (genvar subband = 0; subband < S; subband++) begin : g_guard
      assert property (trial_go |-> !overwritten[2*subband+use_buf[subband]])
      else $error("trial started on sub-band %0d's overwritten window", subband);
    end
  endgenerate

  // A restart of the set's beam to a lower index reuses ring positions: from four clocks after it
  // no further trial of the set starts
  logic [2:0] lower_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lower_age <= '0;
    end else if (set_go) begin
      lower_age <= '0;
    end else if (in_new_valid && in_new_restart && in_new_beam == fetch_beam &&
                 in_new_index <= newest[fetch_beam]) begin
      lower_age <= 3'd1;
    end else if (lower_age != 3'd0 && lower_age != 3'd7) begin
      lower_age <= lower_age + 3'd1;
    end
  end

  logic [IW-1:0] newest[FDMT_BEAMS];

  always_ff @(posedge clk) begin
    if (in_new_valid) newest[in_new_beam] <= in_new_index;
  end

  assert property (lower_age >= 3'd5 |-> !trial_go)
  else $error("trial started after a restart of its beam to a lower index");

  // Reachability
  cover property (window_done && overwritten[window_done_buf]);
  cover property (burst_go && burst_beats == 5'd16);
  cover property (burst_go && burst_beats < 5'd16);
  cover property (sum_valid && !sum_ready && sum_first);
  cover property (set_go && $past(sum_idle));

endmodule

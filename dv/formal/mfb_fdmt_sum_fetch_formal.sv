// Ring guard of the second stage's fetch engine on the proof build (two beams, two sub-bands,
// T = 32, eight trials, R = 128): a window whose beam admits an index at or above the window's
// first sample plus R before its last beat is in is marked overtaken when it is done, so no trial
// starts on it (a trial starts only on windows that are done and not marked, which the bound
// checker also tests in simulation). The plan is any fixed plan the registers accept. One block set
// starts at any block, the beam's newest index only rises (a restart to a lower index cuts the set
// before any further trial, which the bound checker tests), and the adder releases only buffers that
// are done and clears them only once the engine is idle. The memory answers with any timing, data
// and response. The proof is bounded at 18 clocks, and the first window can be done at clock 14.
module mfb_fdmt_sum_fetch_formal (
    clk,
    set_go,
    set_beam,
    set_start,
    fetch_stop,
    newest_next,
    buf_release,
    buf_clear,
    m_axi_arready,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rvalid
);

`include "mfb_fdmt_defs.vh"

  localparam int IW = FDMT_INDEX_W;
  localparam int S = FDMT_SUBBANDS;
  localparam int BUFS = 2 * S;
  localparam int BURSTS = 16;
  localparam logic [10:0] TRIALS = 11'(FDMT_TRIALS);

  input logic clk;
  input logic set_go;
  input logic set_beam;
  input logic [IW-1:0] set_start;
  input logic fetch_stop;
  input logic [2*IW-1:0] newest_next;
  input logic [BUFS-1:0] buf_release;
  input logic buf_clear;
  input logic m_axi_arready;
  input logic [127:0] m_axi_rdata;
  input logic [1:0] m_axi_rresp;
  input logic m_axi_rvalid;

  // Reset once at the start
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // A fixed plan: ratios the registers accept, one to four rows, and each sub-band's first row and
  // last offset as the plan tables derive them
  (* anyconst *) logic [16:0] row_ratio[S];
  (* anyconst *) logic [16:0] offset_ratio[S];
  (* anyconst *) logic [10:0] rows[S];

  logic ahead_subband;
  wire [16:0] ahead_row_ratio = row_ratio[ahead_subband];
  wire [16:0] ahead_offset_ratio = offset_ratio[ahead_subband];
  wire [10:0] ahead_rows = rows[ahead_subband];
  wire [15:0] ahead_base = ahead_subband ? 16'(rows[0]) : 16'd0;
  wire [27:0] last_product = 28'(TRIALS - 11'd1) * 28'(ahead_offset_ratio) + 28'd32768;
  wire [FDMT_TRIAL_W:0] ahead_last_offset = last_product[16+:FDMT_TRIAL_W+1];

  always_comb begin
    for (int subband = 0; subband < S; subband++) begin
      assume (row_ratio[subband] <= 17'd65536 && offset_ratio[subband] <= 17'd65536);
      assume (rows[subband] >= 11'd1 && rows[subband] <= 11'd4);
    end
  end

  // Newest admitted index of every beam, rising only
  logic [2*IW-1:0] newest;

  always_ff @(posedge clk) begin
    if (init) newest <= '0;
    else newest <= newest_next;
  end

  always_comb begin
    for (int beam = 0; beam < 2; beam++) begin
      assume (newest_next[beam*IW+:IW] >= newest[beam*IW+:IW]);
    end
  end

  // The design under proof
  logic m_axi_arvalid;
  logic [63:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic m_axi_rready;
  logic m_axi_rlast;
  logic [BUFS-1:0] buf_done;
  logic [BUFS-1:0] buf_overtaken;
  logic fetch_idle;

  mfb_fdmt_sum_fetch dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_base         (64'd0),
      .regs_trials       (TRIALS),
      .set_go            (set_go),
      .set_beam          (set_beam),
      .set_start         (set_start),
      .fetch_stop        (fetch_stop),
      .beam_newest       (newest),
      .ahead_subband     (ahead_subband),
      .ahead_row_ratio   (ahead_row_ratio),
      .ahead_offset_ratio(ahead_offset_ratio),
      .ahead_rows        (ahead_rows),
      .ahead_base        (ahead_base),
      .ahead_last_offset (ahead_last_offset),
      .buf_release       (buf_release),
      .buf_clear         (buf_clear),
      .buf_done          (buf_done),
      .buf_error         (),
      .buf_overtaken     (buf_overtaken),
      .buf_zero          (),
      .buf_start         (),
      .buf_beats         (),
      .cache_we          (),
      .cache_addr        (),
      .cache_wdata       (),
      .m_axi_arid        (),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (),
      .m_axi_arburst     (),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (4'd0),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .fetch_idle        (fetch_idle),
      .fetch_cnt_rerr    ()
  );

  // One block set, started once the ports are open
  logic started;

  always_ff @(posedge clk) begin
    if (init) started <= 1'b0;
    else if (set_go) started <= 1'b1;
  end

  always_comb begin
    assume (!set_go || (!started && !init && set_start[FDMT_BLOCK_W-1:0] == '0));
    assume (!buf_clear || fetch_idle);
    for (int buffer = 0; buffer < BUFS; buffer++) begin
      assume (!buf_release[buffer] || buf_done[buffer]);
    end
  end

  // Memory: beats only for accepted reads, RLAST on the last beat of each
  logic [7:0] burst_length[BURSTS];
  logic [4:0] bursts_issued;
  logic [4:0] bursts_done;
  logic [7:0] beat;
  wire ar_done = m_axi_arvalid && m_axi_arready;
  wire r_done = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk) begin
    if (init) begin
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
        bursts_done <= bursts_done + 5'(m_axi_rlast);
      end
    end
  end

  assign m_axi_rlast = beat == burst_length[bursts_done%BURSTS];

  always_comb begin
    assume (!m_axi_rvalid || bursts_done != bursts_issued);
  end

  // Windows admitted over while fetched
  logic fetch_beam;
  logic [IW-1:0] fetch_start;
  logic [BUFS-1:0] loading;
  logic [BUFS-1:0] overwritten;
  logic [IW-1:0] window_first[BUFS];
  wire [IW-1:0] beam_newest = newest[fetch_beam*IW+:IW];

  always_ff @(posedge clk) begin
    if (set_go) begin
      fetch_beam  <= set_beam;
      fetch_start <= set_start;
    end
  end

  always_ff @(posedge clk) begin
    if (init) begin
      loading <= '0;
      overwritten <= '0;
    end else begin
      for (int buffer = 0; buffer < BUFS; buffer++) begin
        if (dut.alloc_go && dut.alloc_buf == 2'(buffer)) begin
          loading[buffer] <= !dut.alloc_zero;
          overwritten[buffer] <= 1'b0;
          window_first[buffer] <= fetch_start + IW'(dut.alloc_start) * 8;
        end else if (loading[buffer]) begin
          if (beam_newest >= window_first[buffer] + FDMT_RING) overwritten[buffer] <= 1'b1;
          if (dut.guard_s1 && dut.guard_buf_s1 == 2'(buffer)) loading[buffer] <= 1'b0;
        end
      end
    end
  end

  // A window that was written again is marked when it is done, and a buffer is never done while
  // its window is still being fetched
  always_ff @(posedge clk) begin
    if (!init) begin
      if (dut.guard_go) assert (!overwritten[dut.guard_buf] || dut.guard_over);
      for (int buffer = 0; buffer < BUFS; buffer++) begin
        assert (!(loading[buffer] && buf_done[buffer]));
      end
    end
  end

  // Reachability: a window done whole, and one marked
  always_ff @(posedge clk) begin
    if (!init) begin
      cover (dut.guard_go && !dut.guard_over);
      cover (dut.guard_go && dut.guard_over);
    end
  end

endmodule

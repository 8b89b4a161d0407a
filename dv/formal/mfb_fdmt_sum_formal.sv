// Second-stage proofs on the proof build (two beams, two sub-bands, T = 32, eight trials, R = 128).
// PROPERTY 0, read after write: a read burst belongs to a set whose span is written through in the
// set's own run (the current run, or the run before for a set that the last restart kept) and reads
// no beat past the one holding the span's last spectrum. PROPERTY 1, ring guard: no trial starts on
// a window whose beam admitted an index at or above its first sample plus R before the window's
// last beat was in.
// The plan is written through its port in the first clocks after reset with any ratios and row
// counts the registers accept, and no spectrum is admitted until the derived tables have settled.
// Spectra and written-through updates come as the input and turn units may send them: indices
// rise within a run, a restart may go to any index, the turn unit's updates never pass the newest
// index of the run it reports, and its restart marker comes before any update of the new run and at
// least five clocks after the restart's admission, since the restart spectrum must first pass stage
// 1. One restart per beam may wait for its marker at a time. Indices stay below 4,096, which keeps
// the solver quick, and the index arithmetic is the same in every bit. The memory answers with any
// timing, data and response, and the output takes samples at any clock. The proof is bounded at 30
// clocks, and the first read burst can be issued at clock 28.
module mfb_fdmt_sum_formal #(
    parameter int PROPERTY = 0
) (
    clk,
    plan_data_free,
    new_valid,
    new_beam,
    new_index,
    new_restart,
    wt_valid,
    wt_beam,
    wt_index,
    mark_valid,
    mark_beam,
    m_axi_arready,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rvalid,
    sum_ready
);

`include "mfb_fdmt_defs.vh"

  localparam int IW = FDMT_INDEX_W;
  localparam int S = FDMT_SUBBANDS;
  localparam int BUFS = 2 * S;
  localparam int PLAN_CLOCKS = 3 * S;
  localparam int SETTLE_CLOCKS = PLAN_CLOCKS + 2 * S + 2;
  localparam int BURSTS = 16;
  localparam logic [10:0] TRIALS = 11'(FDMT_TRIALS);
  localparam logic [63:0] INDEX_LIMIT = 64'd4096;

  input logic clk;
  input logic [31:0] plan_data_free;
  input logic new_valid;
  input logic new_beam;
  input logic [IW-1:0] new_index;
  input logic new_restart;
  input logic wt_valid;
  input logic wt_beam;
  input logic [IW-1:0] wt_index;
  input logic mark_valid;
  input logic mark_beam;
  input logic m_axi_arready;
  input logic [127:0] m_axi_rdata;
  input logic [1:0] m_axi_rresp;
  input logic m_axi_rvalid;
  input logic sum_ready;

  // Reset once at the start
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // Plan writes, one entry a clock: row counts, row ratios, offset ratios
  logic [7:0] age;
  always_ff @(posedge clk) begin
    if (init) age <= '0;
    else if (age != 8'hFF) age <= age + 8'd1;
  end

  wire plan_we = !init && age < PLAN_CLOCKS;
  wire [3:0] plan_table = (age < S) ? 4'(FDMT_LEVELS) : (age < 2 * S) ? 4'd8 : 4'd9;
  wire [15:0] plan_entry = 16'(age % S);

  always_comb begin
    if (plan_we && age < S) begin
      assume (plan_data_free[27:17] >= 11'd1 && plan_data_free[27:17] <= 11'd4);
    end else if (plan_we) begin
      assume (plan_data_free[16:0] <= 17'd65536);
    end
  end

  // The design under proof
  logic m_axi_arvalid;
  logic [63:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic m_axi_rready;
  logic m_axi_rlast;

  mfb_fdmt_sum dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_enable          (1'b1),
      .regs_beams           (4'd2),
      .regs_trials          (TRIALS),
      .regs_offset          (24'd0),
      .regs_shift           (5'd0),
      .regs_base            (64'd0),
      .plan_we              (plan_we),
      .plan_table           (plan_table),
      .plan_entry           (plan_entry),
      .plan_data            (plan_data_free),
      .in_new_valid         (new_valid),
      .in_new_beam          (new_beam),
      .in_new_index         (new_index),
      .in_new_restart       (new_restart),
      .in_swap_valid        (1'b0),
      .in_swap_index        (64'd0),
      .turn_wt_valid        (wt_valid),
      .turn_wt_beam         (wt_beam),
      .turn_wt_index        (wt_index),
      .turn_restart_valid   (mark_valid),
      .turn_restart_beam    (mark_beam),
      .turn_restart_index   (64'd0),
      .turn_restart_lower   (1'b0),
      .turn_lost_valid      (1'b0),
      .turn_lost_beam       (1'b0),
      .turn_lost_first      (64'd0),
      .turn_lost_last       (64'd0),
      .m_axi_arid           (),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (),
      .m_axi_arburst        (),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (4'd0),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .sum_valid            (),
      .sum_ready            (sum_ready),
      .sum_sample           (),
      .sum_first            (),
      .sum_last             (),
      .sum_beam             (),
      .sum_trial            (),
      .sum_index            (),
      .sum_restart          (),
      .sum_cnt_sets         (),
      .sum_cnt_drop_restart (),
      .sum_cnt_drop_swap    (),
      .sum_cnt_drop_overtake(),
      .sum_cnt_drop_error   (),
      .sum_cnt_drop_disable (),
      .sum_cnt_saturate     (),
      .sum_cnt_plan_err     (),
      .sum_cnt_rerr         (),
      .sum_idle             ()
  );

  // ------------------------------------------------------------------
  // Spectra and the turn unit's reports
  // ------------------------------------------------------------------

  logic [1:0] live;
  logic [IW-1:0] newest[2];
  logic [1:0] pending;
  logic [IW-1:0] pending_index[2];
  logic [IW-1:0] turn_newest[2];
  logic [1:0] written_valid;
  logic [IW-1:0] written[2];
  logic [1:0] earlier_valid;
  logic [IW-1:0] earlier[2];
  logic [IW-1:0] run_start[2];
  logic [3:0] pending_age[2];

  always_ff @(posedge clk) begin
    if (init) begin
      live <= '0;
      pending <= '0;
      written_valid <= '0;
      earlier_valid <= '0;
      for (int beam = 0; beam < 2; beam++) begin
        newest[beam] <= '0;
        pending_index[beam] <= '0;
        turn_newest[beam] <= '0;
        written[beam] <= '0;
        earlier[beam] <= '0;
        run_start[beam] <= '0;
        pending_age[beam] <= '0;
      end
    end else begin
      if (new_valid) begin
        newest[new_beam] <= new_index;
        live[new_beam] <= 1'b1;
        if (new_restart) begin
          pending[new_beam] <= 1'b1;
          pending_index[new_beam] <= new_index;
        end else if (!pending[new_beam]) begin
          turn_newest[new_beam] <= new_index;
        end
      end
      for (int beam = 0; beam < 2; beam++) begin
        if (new_valid && new_restart && new_beam == 1'(beam)) pending_age[beam] <= 4'd0;
        else if (pending_age[beam] != 4'hF) pending_age[beam] <= pending_age[beam] + 4'd1;
      end
      if (mark_valid) begin
        pending[mark_beam] <= 1'b0;
        run_start[mark_beam] <= pending_index[mark_beam];
        turn_newest[mark_beam] <= newest[mark_beam];
        written_valid[mark_beam] <= 1'b0;
        if (written_valid[mark_beam]) begin
          earlier_valid[mark_beam] <= 1'b1;
          earlier[mark_beam] <= written[mark_beam];
        end
      end
      if (wt_valid) begin
        written_valid[wt_beam] <= 1'b1;
        written[wt_beam] <= wt_index;
      end
    end
  end

  always_comb begin
    if (init || age < SETTLE_CLOCKS) begin
      assume (!new_valid && !wt_valid && !mark_valid);
    end
    if (new_valid) begin
      assume (new_index < INDEX_LIMIT);
      assume (new_restart || (live[new_beam] && new_index > newest[new_beam]));
      assume (!new_restart || !pending[new_beam]);
      assume (!new_restart || !(mark_valid && mark_beam == new_beam));
    end
    if (mark_valid) begin
      assume (pending[mark_beam] && !wt_valid);
    end
    if (mark_valid) begin
      assume (pending_age[mark_beam] >= 4'd5);
    end
    if (wt_valid) begin
      assume (live[wt_beam]);
      assume (wt_index <= (pending[wt_beam] ? turn_newest[wt_beam] : newest[wt_beam]));
      assume (!written_valid[wt_beam] || wt_index >= written[wt_beam]);
    end
  end

  // ------------------------------------------------------------------
  // Memory: beats only for accepted reads, RLAST on the last beat of each
  // ------------------------------------------------------------------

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

  // ------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------

  logic fetch_beam;
  logic [IW-1:0] fetch_start;

  always_ff @(posedge clk) begin
    if (dut.set_go) begin
      fetch_beam  <= dut.set_beam;
      fetch_start <= dut.set_start;
    end
  end

  // First and last sample of the burst issued this clock, and the last spectrum of its set's span
  wire [IW-1:0] burst_first = fetch_start + IW'((IW'(dut.u_fetch.ar_pos) * 8 - fetch_start) % FDMT_RING);
  wire [IW-1:0] burst_last = burst_first + IW'(dut.u_fetch.burst_beats) * 8 - 1;
  wire [IW-1:0] span_last = fetch_start + FDMT_BLOCK + IW'(TRIALS) - 2;
  wire raw_own = fetch_start >= run_start[fetch_beam] && written_valid[fetch_beam] &&
      span_last <= written[fetch_beam];
  wire raw_kept = span_last < run_start[fetch_beam] && earlier_valid[fetch_beam] &&
      span_last <= earlier[fetch_beam];
  wire raw_inside = burst_last <= {span_last[IW-1:3], 3'd7};

  // Windows admitted over while fetched
  logic [BUFS-1:0] loading;
  logic [BUFS-1:0] overwritten;
  logic [IW-1:0] window_first[BUFS];

  always_ff @(posedge clk) begin
    if (init) begin
      loading <= '0;
      overwritten <= '0;
    end else begin
      for (int buffer = 0; buffer < BUFS; buffer++) begin
        if (dut.u_fetch.alloc_go && dut.u_fetch.alloc_buf == 2'(buffer)) begin
          loading[buffer] <= !dut.u_fetch.alloc_zero;
          overwritten[buffer] <= 1'b0;
          window_first[buffer] <= fetch_start + IW'(dut.u_fetch.alloc_start) * 8;
        end else if (loading[buffer]) begin
          if (new_valid && new_beam == fetch_beam && !new_restart &&
              new_index >= window_first[buffer] + FDMT_RING) begin
            overwritten[buffer] <= 1'b1;
          end
          if (dut.u_fetch.guard_s1 && dut.u_fetch.guard_buf_s1 == 2'(buffer)) loading[buffer] <= 1'b0;
        end
      end
    end
  end

  wire [1:0] use_buf = dut.u_trial.use_buf;
  wire guard_ok = !(dut.u_trial.trial_go && (overwritten[{1'b0, use_buf[0]}] || overwritten[{1'b1, use_buf[1]}]));

  always_ff @(posedge clk) begin
    if (!init) begin
      if (PROPERTY == 0) begin
        if (dut.u_fetch.burst_go) assert ((raw_own || raw_kept) && raw_inside);
      end else begin
        assert (guard_ok);
      end
    end
  end

  // Reachability: a read burst, a trial start, and a window overwritten while fetched
  always_ff @(posedge clk) begin
    if (!init) begin
      cover (dut.u_fetch.burst_go && raw_own);
      cover (dut.u_trial.trial_go);
      cover (|overwritten);
    end
  end

endmodule

// Read-after-write proof and its reach targets for the second stage on the proof build
module mfb_fdmt_sum_formal #(
    parameter int PROPERTY = 0
) (
    clk,
    new_valid,
    new_beam,
    new_low,
    new_restart,
    wt_valid,
    wt_beam,
    wt_low,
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
  localparam int BURSTS = 16;
  localparam int START_CLOCKS = 3;
  localparam int SETTLE_CLOCKS = 2 * S + 2;
  localparam logic [10:0] TRIALS = 11'(FDMT_TRIALS);

  // Indices stay below 4,096. The upper bits are tied off rather than assumed zero, so that the
  // solver folds the 64-bit index arithmetic down to these bits.
  localparam int LOW_W = 12;

  input logic clk;
  input logic new_valid;
  input logic new_beam;
  input logic [LOW_W-1:0] new_low;
  input logic new_restart;
  input logic wt_valid;
  input logic wt_beam;
  input logic [LOW_W-1:0] wt_low;
  input logic mark_valid;
  input logic mark_beam;
  input logic m_axi_arready;
  input logic [127:0] m_axi_rdata;
  input logic [1:0] m_axi_rresp;
  input logic m_axi_rvalid;
  input logic sum_ready;

  wire [IW-1:0] new_index = IW'(new_low);
  wire [IW-1:0] wt_index = IW'(wt_low);

  // Reset once at the start
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  logic [7:0] age;
  always_ff @(posedge clk) begin
    if (init) age <= '0;
    else if (age != 8'hFF) age <= age + 8'd1;
  end

  // Plan of the band whose top is 32 channel widths, as the plan generator makes it for eight
  // channels, eight trials, two levels and T = 32. The tables hold it from the start, as after a
  // write before the first spectrum, so the port stays quiet.
  localparam logic [10:0] PLAN_ROWS[S] = '{11'd4, 11'd5};
  localparam logic [16:0] PLAN_ROW_RATIO[S] = '{17'd25794, 17'd39742};
  localparam logic [16:0] PLAN_OFFSET_RATIO[S] = '{17'd25794, 17'd65536};
  localparam logic [15:0] PLAN_BASE[S] = '{16'd0, 16'd4};
  localparam logic [3:0] PLAN_LAST_OFFSET[S] = '{4'd3, 4'd7};

  always_comb begin
    for (int subband = 0; subband < S; subband++) begin
      assume (dut.u_plan.rows[subband] == PLAN_ROWS[subband]);
      assume (dut.u_plan.row_ratio[subband] == PLAN_ROW_RATIO[subband]);
      assume (dut.u_plan.offset_ratio[subband] == PLAN_OFFSET_RATIO[subband]);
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
      .plan_we              (1'b0),
      .plan_table           (4'd0),
      .plan_entry           (16'd0),
      .plan_data            (32'd0),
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
  logic [1:0] pending_ends_run;
  logic [IW-1:0] pending_index[2];
  logic [IW-1:0] turn_newest[2];
  logic [1:0] written_valid;
  logic [IW-1:0] written[2];
  logic [1:0] earlier_valid;
  logic [IW-1:0] earlier[2];
  logic [IW-1:0] run_start[2];
  logic [1:0] run_after_run;
  logic [3:0] pending_age[2];

  always_ff @(posedge clk) begin
    if (init) begin
      live <= '0;
      pending <= '0;
      pending_ends_run <= '0;
      written_valid <= '0;
      earlier_valid <= '0;
      run_after_run <= '0;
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
          pending_ends_run[new_beam] <= live[new_beam];
          pending_index[new_beam] <= new_index;
        end else if (!pending[new_beam]) begin
          turn_newest[new_beam] <= new_index;
        end
      end
      for (int beam = 0; beam < 2; beam++) begin
        if (new_valid && new_restart && new_beam == 1'(beam)) pending_age[beam] <= 4'd0;
        else if (pending_age[beam] != 4'hF) pending_age[beam] <= pending_age[beam] + 4'd1;
      end

      // A spectrum admitted with the marker belongs to the run that the marker opens
      if (mark_valid) begin
        pending[mark_beam] <= 1'b0;
        run_start[mark_beam] <= pending_index[mark_beam];
        run_after_run[mark_beam] <= pending_ends_run[mark_beam];
        turn_newest[mark_beam] <= (new_valid && new_beam == mark_beam) ? new_index : newest[mark_beam];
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
    if (init || age < START_CLOCKS) begin
      assume (!new_valid && !wt_valid && !mark_valid);
    end
    if (new_valid) begin
      assume (new_restart || (live[new_beam] && new_index > newest[new_beam]));
      assume (!new_restart || !pending[new_beam]);
      assume (!new_restart || !(mark_valid && mark_beam == new_beam));
    end
    if (mark_valid) begin
      assume (pending[mark_beam] && !wt_valid);
      assume (pending_age[mark_beam] >= 4'd5);
      assume (!pending_ends_run[mark_beam] ||
              (written_valid[mark_beam] && written[mark_beam] == turn_newest[mark_beam]));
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

  logic [BURSTS*8-1:0] burst_length;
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
        burst_length[8*bursts_issued[3:0]+:8] <= m_axi_arlen;
        bursts_issued <= bursts_issued + 1'b1;
      end
      if (r_done) begin
        beat <= m_axi_rlast ? 8'd0 : beat + 1'b1;
        bursts_done <= bursts_done + 5'(m_axi_rlast);
      end
    end
  end

  assign m_axi_rlast = beat == burst_length[8*bursts_done[3:0]+:8];

  always_comb begin
    assume (!m_axi_rvalid || bursts_done != bursts_issued);
  end

  // ------------------------------------------------------------------
  // Read after write
  // ------------------------------------------------------------------

  // A set may start once its span is written through in its own run: the current run, or the run
  // before for a set that the last restart kept
  function automatic logic span_written(input logic beam, input logic [IW-1:0] start);
    logic [IW-1:0] last;
    last = start + FDMT_BLOCK + IW'(TRIALS) - 2;
    return (start >= run_start[beam] && written_valid[beam] && last <= written[beam]) ||
        (last < run_start[beam] && earlier_valid[beam] && last <= earlier[beam]);
  endfunction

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
  wire burst_inside = burst_last <= {span_last[IW-1:3], 3'd7};
  wire burst_go = dut.u_fetch.burst_go;

  // Reads of a set of a run that a restart opened after an earlier run, and of a set that a
  // restart kept
  wire read_after_run = burst_go && fetch_start >= run_start[fetch_beam] && run_after_run[fetch_beam];
  wire read_kept = burst_go && fetch_start < run_start[fetch_beam];

  // PROPERTY 2 and 3 assert that a read is never reached, and their jobs expect the failure
  always_ff @(posedge clk) begin
    if (!init) begin
      case (PROPERTY)
        0: begin
          if (dut.set_go) assert (span_written(dut.set_beam, dut.set_start));
          assert (!(dut.set_go && age < SETTLE_CLOCKS));
          if (age >= SETTLE_CLOCKS) begin
            for (int subband = 0; subband < S; subband++) begin
              assert (dut.u_plan.base[subband] == PLAN_BASE[subband]);
              assert (dut.u_plan.last_offset[subband] == PLAN_LAST_OFFSET[subband]);
            end
          end
        end
        1: if (burst_go) assert (burst_inside);
        2: assert (!read_kept);
        default: assert (!read_after_run);
      endcase
    end
  end

endmodule

// Cover points of the FDMT front end's test plan, at its ports and between its units
module mfb_fdmt_plan_cover (
    clk,
    rst_n,
    s_axis_spec_tuser,
    s_axis_spec_tvalid,
    s_axis_spec_tready,
    m_axis_tuser,
    m_axis_tvalid,
    m_axis_tlast,
    m_axis_tready,
    m_axi_wstrb,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_rresp,
    m_axi_rvalid,
    m_axi_rready,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    regs_enable,
    regs_active_trials,
    in_swap_pending,
    in_new_valid,
    in_ch_valid,
    in_ch_ready,
    in_ch_last,
    in_cnt_gap,
    tree_row_valid,
    tree_row_ready,
    tree_row_last,
    tree_spec_beam,
    tree_spec_index,
    tree_spec_restart,
    turn_wt_valid,
    turn_wt_beam,
    turn_wt_index,
    turn_restart_valid,
    turn_restart_beam,
    sum_cnt_drop_swap,
    sum_cnt_drop_overtake
);

  `include "mfb_fdmt_defs.vh"

  localparam BW = FDMT_BEAM_W;
  localparam IW = FDMT_INDEX_W;

  input logic clk;
  input logic rst_n;
  input logic [15:0] s_axis_spec_tuser;
  input logic s_axis_spec_tvalid;
  input logic s_axis_spec_tready;
  input logic [15:0] m_axis_tuser;
  input logic m_axis_tvalid;
  input logic m_axis_tlast;
  input logic m_axis_tready;
  input logic [15:0] m_axi_wstrb;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic [1:0] m_axi_bresp;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [1:0] m_axi_rresp;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic [FDMT_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic [31:0] s_axil_wdata;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic regs_enable;
  input logic [FDMT_ACTIVE_TRIALS_W-1:0] regs_active_trials;
  input logic in_swap_pending;
  input logic in_new_valid;
  input logic in_ch_valid;
  input logic in_ch_ready;
  input logic in_ch_last;
  input logic in_cnt_gap;
  input logic tree_row_valid;
  input logic tree_row_ready;
  input logic tree_row_last;
  input logic [BW-1:0] tree_spec_beam;
  input logic [IW-1:0] tree_spec_index;
  input logic tree_spec_restart;
  input logic turn_wt_valid;
  input logic [BW-1:0] turn_wt_beam;
  input logic [IW-1:0] turn_wt_index;
  input logic turn_restart_valid;
  input logic [BW-1:0] turn_restart_beam;
  input logic sum_cnt_drop_swap;
  input logic sum_cnt_drop_overtake;

  default clocking cb @(posedge clk);
  endclocking

  // Input framing and continuity
  c_restart_flag :
  cover property (disable iff (!rst_n)
      s_axis_spec_tvalid && s_axis_spec_tready && s_axis_spec_tuser[FDMT_IH_HEADER_BIT]
      && s_axis_spec_tuser[FDMT_IH_RESTART_BIT]);
  c_gap :
  cover property (disable iff (!rst_n) in_cnt_gap);

  // Spectra admitted and not yet taken by the tree
  localparam HOLD_W = $clog2(FDMT_BEAMS + 2) + 1;
  logic signed [HOLD_W-1:0] held_spectra;

  always_ff @(posedge clk) begin
    if (!rst_n) held_spectra <= '0;
    else
      held_spectra <= held_spectra + HOLD_W'(in_new_valid)
          - HOLD_W'(in_ch_valid && in_ch_ready && in_ch_last);
  end

  c_fifo_full_set :
  cover property (disable iff (!rst_n) held_spectra == HOLD_W'(FDMT_BEAMS));

  // A gap's restart flushes the beam's open tile. The flush comes once the restart spectrum has
  // passed stage 1, so we look for a partial strobe within a window after the gap.
  localparam GAP_WINDOW = 32768;
  logic [$clog2(GAP_WINDOW)-1:0] gap_window;

  always_ff @(posedge clk) begin
    if (!rst_n) gap_window <= '0;
    else if (in_cnt_gap) gap_window <= '1;
    else if (gap_window != 0) gap_window <= gap_window - 1'b1;
  end

  c_partial_tile_at_gap :
  cover property (disable iff (!rst_n)
      m_axi_wvalid && m_axi_wready && m_axi_wstrb != 16'hffff && gap_window != 0);

  // Stage 2 waits on the written-through index. A beam waits when stage 1 has passed the tile
  // that holds a block's readiness point and the writes up to it have not all answered.
  logic [IW-1:0] produced[FDMT_BEAMS];
  logic [IW-1:0] restart_index[FDMT_BEAMS];
  logic [IW-1:0] written[FDMT_BEAMS];
  logic [FDMT_BEAMS-1:0] produced_valid;
  logic [FDMT_BEAMS-1:0] written_valid;
  logic [FDMT_BEAMS-1:0] waiting;
  wire row_done = tree_row_valid && tree_row_ready && tree_row_last;
  wire [IW-1:0] span = IW'(FDMT_BLOCK) + IW'(regs_active_trials) - IW'(2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      produced_valid <= '0;
      written_valid  <= '0;
    end else begin
      if (row_done) begin
        produced_valid[tree_spec_beam] <= 1'b1;
        produced[tree_spec_beam] <= tree_spec_index;
        if (tree_spec_restart) begin
          restart_index[tree_spec_beam] <= tree_spec_index;
          written_valid[tree_spec_beam] <= 1'b0;
        end
      end
      if (turn_restart_valid) written_valid[turn_restart_beam] <= 1'b0;
      if (turn_wt_valid) begin
        written_valid[turn_wt_beam] <= 1'b1;
        written[turn_wt_beam] <= turn_wt_index;
      end
    end
  end

  always_comb begin
    for (int beam = 0; beam < FDMT_BEAMS; beam++) begin
      logic [IW-1:0] block_start;
      logic [IW-1:0] ready_point;
      block_start = ((produced[beam] - span) >> FDMT_BLOCK_W) << FDMT_BLOCK_W;
      ready_point = block_start + span;
      waiting[beam] = produced_valid[beam] && produced[beam] >= span
          && block_start >= restart_index[beam] && (ready_point | IW'(7)) <= produced[beam]
          && (!written_valid[beam] || written[beam] < ready_point);
    end
  end

  c_wait_written_through :
  cover property (disable iff (!rst_n) regs_enable && waiting != '0);

  // Block sets dropped by a mask swap and by overtaking
  c_swap_under_traffic :
  cover property (disable iff (!rst_n) sum_cnt_drop_swap);
  c_ring_overtaken :
  cover property (disable iff (!rst_n) sum_cnt_drop_overtake);

  // Error responses on the memory
  c_write_error :
  cover property (disable iff (!rst_n) m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00);
  c_read_error :
  cover property (disable iff (!rst_n) m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00);

  // Disable and enable
  logic enable_seen;
  logic disabled_after_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_seen <= 1'b0;
      disabled_after_run <= 1'b0;
    end else begin
      enable_seen <= regs_enable;
      if (enable_seen && !regs_enable) disabled_after_run <= 1'b1;
    end
  end

  c_disable_reenable :
  cover property (disable iff (!rst_n) disabled_after_run && !enable_seen && regs_enable);

  // A block set is open from its first header until the last block of its last trial
  logic [FDMT_OH_TRIAL_W-1:0] out_trial;
  logic set_open;
  wire out_take = m_axis_tvalid && m_axis_tready;
  wire out_header = m_axis_tuser[FDMT_OH_HEADER_BIT];
  wire [FDMT_OH_TRIAL_W-1:0] header_trial = m_axis_tuser[FDMT_OH_TRIAL_LSB+:FDMT_OH_TRIAL_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_trial <= '0;
      set_open  <= 1'b0;
    end else if (out_take) begin
      if (out_header) begin
        out_trial <= header_trial;
        if (header_trial == 0) set_open <= 1'b1;
      end else if (m_axis_tlast && FDMT_ACTIVE_TRIALS_W'(out_trial) + 1'b1 >= regs_active_trials) begin
        set_open <= 1'b0;
      end
    end
  end

  c_disable_bank_stalled :
  cover property (disable iff (!rst_n)
      enable_seen && !regs_enable && set_open && m_axis_tvalid && !m_axis_tready);

  // Register writes refused
  logic [11:0] write_word;
  logic write_enable_bit;

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) write_word <= {s_axil_awaddr[11:2], 2'b00};
    if (s_axil_wvalid && s_axil_wready) write_enable_bit <= s_axil_wdata[0];
  end

  wire refused = s_axil_bvalid && s_axil_bready && s_axil_bresp == FDMT_AXI_RESP_SLVERR;

  c_enable_refused :
  cover property (disable iff (!rst_n) refused && write_word == FDMT_REG_CTRL && write_enable_bit);
  c_mask_write_pending :
  cover property (disable iff (!rst_n)
      refused && write_word >= FDMT_REG_MASK && in_swap_pending);

endmodule

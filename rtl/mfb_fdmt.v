// FDMT dedispersion front end, top level. The corner turn owns the write channels of the memory
// master and the second stage its read channels, so the two directions never share a channel.
module mfb_fdmt #(
    parameter AXI_ID_W = 4
) (
    input wire clk,
    input wire rst_n,

    // spectra in
    input  wire [63:0] s_axis_spec_tdata,
    input  wire [15:0] s_axis_spec_tuser,
    input  wire        s_axis_spec_tvalid,
    input  wire        s_axis_spec_tlast,
    output wire        s_axis_spec_tready,

    // series blocks out, in the bank's input format
    output wire [63:0] m_axis_tdata,
    output wire [15:0] m_axis_tuser,
    output wire        m_axis_tvalid,
    output wire        m_axis_tlast,
    input  wire        m_axis_tready,

    // row store
    output wire [AXI_ID_W-1:0] m_axi_awid,
    output wire [        63:0] m_axi_awaddr,
    output wire [         7:0] m_axi_awlen,
    output wire [         2:0] m_axi_awsize,
    output wire [         1:0] m_axi_awburst,
    output wire                m_axi_awvalid,
    input  wire                m_axi_awready,
    output wire [       127:0] m_axi_wdata,
    output wire [        15:0] m_axi_wstrb,
    output wire                m_axi_wlast,
    output wire                m_axi_wvalid,
    input  wire                m_axi_wready,
    input  wire [AXI_ID_W-1:0] m_axi_bid,
    input  wire [         1:0] m_axi_bresp,
    input  wire                m_axi_bvalid,
    output wire                m_axi_bready,
    output wire [AXI_ID_W-1:0] m_axi_arid,
    output wire [        63:0] m_axi_araddr,
    output wire [         7:0] m_axi_arlen,
    output wire [         2:0] m_axi_arsize,
    output wire [         1:0] m_axi_arburst,
    output wire                m_axi_arvalid,
    input  wire                m_axi_arready,
    input  wire [AXI_ID_W-1:0] m_axi_rid,
    input  wire [       127:0] m_axi_rdata,
    input  wire [         1:0] m_axi_rresp,
    input  wire                m_axi_rlast,
    input  wire                m_axi_rvalid,
    output wire                m_axi_rready,

    // registers
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    output wire irq
);

  `include "mfb_fdmt_defs.vh"

  localparam BW = FDMT_BEAM_W;
  localparam IW = FDMT_INDEX_W;
  localparam MASK_WORD_W = (FDMT_MASK_WORDS > 1) ? $clog2(FDMT_MASK_WORDS) : 1;
  localparam TREE_ERR_W = 4;
  localparam SUM_PLAN_W = 32;

  // reset
  wire core_rst_n;

  // configuration from the registers
  wire regs_enable;
  wire [FDMT_ACTIVE_BEAMS_W-1:0] regs_active_beams;
  wire [FDMT_ACTIVE_TRIALS_W-1:0] regs_active_trials;
  wire [FDMT_OFFSET_W-1:0] regs_out_offset;
  wire [FDMT_SHIFT_W-1:0] regs_out_shift;
  wire [FDMT_VALUE_W-1:0] regs_fill;
  wire [FDMT_AXI_ADDR_W-1:0] regs_base;
  wire regs_plan_we;
  wire [FDMT_TABLE_W-1:0] regs_plan_table;
  wire [FDMT_ENTRY_W-1:0] regs_plan_entry;
  wire [FDMT_PE_W-1:0] regs_plan_data;
  wire regs_mask_we;
  wire [MASK_WORD_W-1:0] regs_mask_waddr;
  wire [31:0] regs_mask_wdata;
  wire [3:0] regs_mask_wstrb;
  wire regs_mask_re;
  wire [MASK_WORD_W-1:0] regs_mask_raddr;
  wire regs_mask_swap;

  // input unit
  wire [31:0] in_mask_rdata;
  wire in_mask_bank;
  wire in_swap_pending;
  wire in_swap_valid;
  wire [IW-1:0] in_swap_index;
  wire in_ch_valid;
  wire [FDMT_VALUE_W-1:0] in_ch_value;
  wire in_ch_first;
  wire in_ch_last;
  wire [BW-1:0] in_spec_beam;
  wire [IW-1:0] in_spec_index;
  wire in_spec_restart;
  wire in_new_valid;
  wire [BW-1:0] in_new_beam;
  wire [IW-1:0] in_new_index;
  wire in_new_restart;
  wire in_cnt_spectra;
  wire in_cnt_restart;
  wire in_cnt_gap;
  wire in_cnt_short;
  wire in_cnt_long;
  wire in_cnt_range;
  wire in_cnt_discard;
  wire in_cnt_overflow;
  wire in_idle;

  // first stage
  wire tree_ch_ready;
  wire tree_row_valid;
  wire [FDMT_ROW_W-1:0] tree_row_value;
  wire tree_row_first;
  wire tree_row_last;
  wire [BW-1:0] tree_spec_beam;
  wire [IW-1:0] tree_spec_index;
  wire tree_spec_restart;
  wire [TREE_ERR_W-1:0] tree_cnt_plan_err;
  wire tree_idle;

  // corner turn
  wire turn_row_ready;
  wire turn_wt_valid;
  wire [BW-1:0] turn_wt_beam;
  wire [IW-1:0] turn_wt_index;
  wire turn_restart_valid;
  wire [BW-1:0] turn_restart_beam;
  wire [IW-1:0] turn_restart_index;
  wire turn_restart_lower;
  wire turn_lost_valid;
  wire [BW-1:0] turn_lost_beam;
  wire [IW-1:0] turn_lost_first;
  wire [IW-1:0] turn_lost_last;
  wire turn_cnt_werr;
  wire turn_idle;

  // second stage
  wire sum_valid;
  wire [FDMT_OUT_W-1:0] sum_sample;
  wire sum_first;
  wire sum_last;
  wire [BW-1:0] sum_beam;
  wire [FDMT_OH_TRIAL_W-1:0] sum_trial;
  wire [IW-1:0] sum_index;
  wire sum_restart;
  wire sum_cnt_sets;
  wire sum_cnt_drop_restart;
  wire sum_cnt_drop_swap;
  wire sum_cnt_drop_overtake;
  wire sum_cnt_drop_error;
  wire sum_cnt_drop_disable;
  wire sum_cnt_saturate;
  wire sum_cnt_plan_err;
  wire sum_cnt_rerr;
  wire sum_idle;

  // output framing
  wire out_sum_ready;
  wire out_idle;

  // The second stage takes the plan entry as a whole register word
  wire [SUM_PLAN_W-1:0] sum_plan_data = {{(SUM_PLAN_W - FDMT_PE_W) {1'b0}}, regs_plan_data};

  mfb_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(core_rst_n)
  );

  mfb_fdmt_in u_in (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .s_axis_spec_tdata (s_axis_spec_tdata),
      .s_axis_spec_tuser (s_axis_spec_tuser),
      .s_axis_spec_tvalid(s_axis_spec_tvalid),
      .s_axis_spec_tready(s_axis_spec_tready),
      .s_axis_spec_tlast (s_axis_spec_tlast),
      .regs_enable       (regs_enable),
      .regs_active_beams (regs_active_beams),
      .regs_fill         (regs_fill),
      .regs_mask_we      (regs_mask_we),
      .regs_mask_waddr   (regs_mask_waddr),
      .regs_mask_wdata   (regs_mask_wdata),
      .regs_mask_wstrb   (regs_mask_wstrb),
      .regs_mask_re      (regs_mask_re),
      .regs_mask_raddr   (regs_mask_raddr),
      .regs_mask_swap    (regs_mask_swap),
      .in_mask_rdata     (in_mask_rdata),
      .in_mask_bank      (in_mask_bank),
      .in_swap_pending   (in_swap_pending),
      .in_swap_valid     (in_swap_valid),
      .in_swap_index     (in_swap_index),
      .in_ch_valid       (in_ch_valid),
      .in_ch_ready       (tree_ch_ready),
      .in_ch_value       (in_ch_value),
      .in_ch_first       (in_ch_first),
      .in_ch_last        (in_ch_last),
      .in_spec_beam      (in_spec_beam),
      .in_spec_index     (in_spec_index),
      .in_spec_restart   (in_spec_restart),
      .in_new_valid      (in_new_valid),
      .in_new_beam       (in_new_beam),
      .in_new_index      (in_new_index),
      .in_new_restart    (in_new_restart),
      .in_cnt_spectra    (in_cnt_spectra),
      .in_cnt_restart    (in_cnt_restart),
      .in_cnt_gap        (in_cnt_gap),
      .in_cnt_short      (in_cnt_short),
      .in_cnt_long       (in_cnt_long),
      .in_cnt_range      (in_cnt_range),
      .in_cnt_discard    (in_cnt_discard),
      .in_cnt_overflow   (in_cnt_overflow),
      .in_idle           (in_idle)
  );

  mfb_fdmt_tree u_tree (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .regs_plan_we     (regs_plan_we),
      .regs_plan_table  (regs_plan_table),
      .regs_plan_entry  (regs_plan_entry),
      .regs_plan_data   (regs_plan_data),
      .in_ch_valid      (in_ch_valid),
      .in_ch_ready      (tree_ch_ready),
      .in_ch_value      (in_ch_value),
      .in_ch_first      (in_ch_first),
      .in_ch_last       (in_ch_last),
      .in_spec_beam     (in_spec_beam),
      .in_spec_index    (in_spec_index),
      .in_spec_restart  (in_spec_restart),
      .tree_row_valid   (tree_row_valid),
      .tree_row_ready   (turn_row_ready),
      .tree_row_value   (tree_row_value),
      .tree_row_first   (tree_row_first),
      .tree_row_last    (tree_row_last),
      .tree_spec_beam   (tree_spec_beam),
      .tree_spec_index  (tree_spec_index),
      .tree_spec_restart(tree_spec_restart),
      .tree_cnt_plan_err(tree_cnt_plan_err),
      .tree_idle        (tree_idle)
  );

  mfb_fdmt_turn #(
      .AXI_ID_W(AXI_ID_W)
  ) u_turn (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .regs_enable       (regs_enable),
      .regs_base         (regs_base),
      .in_idle           (in_idle),
      .tree_idle         (tree_idle),
      .tree_row_valid    (tree_row_valid),
      .tree_row_ready    (turn_row_ready),
      .tree_row_value    (tree_row_value),
      .tree_row_first    (tree_row_first),
      .tree_row_last     (tree_row_last),
      .tree_spec_beam    (tree_spec_beam),
      .tree_spec_index   (tree_spec_index),
      .tree_spec_restart (tree_spec_restart),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .turn_wt_valid     (turn_wt_valid),
      .turn_wt_beam      (turn_wt_beam),
      .turn_wt_index     (turn_wt_index),
      .turn_restart_valid(turn_restart_valid),
      .turn_restart_beam (turn_restart_beam),
      .turn_restart_index(turn_restart_index),
      .turn_restart_lower(turn_restart_lower),
      .turn_lost_valid   (turn_lost_valid),
      .turn_lost_beam    (turn_lost_beam),
      .turn_lost_first   (turn_lost_first),
      .turn_lost_last    (turn_lost_last),
      .turn_cnt_werr     (turn_cnt_werr),
      .turn_idle         (turn_idle)
  );

  mfb_fdmt_sum #(
      .AXI_ID_W(AXI_ID_W)
  ) u_sum (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .regs_enable          (regs_enable),
      .regs_beams           (regs_active_beams),
      .regs_trials          (regs_active_trials),
      .regs_offset          (regs_out_offset),
      .regs_shift           (regs_out_shift),
      .regs_base            (regs_base),
      .plan_we              (regs_plan_we),
      .plan_table           (regs_plan_table),
      .plan_entry           (regs_plan_entry),
      .plan_data            (sum_plan_data),
      .in_new_valid         (in_new_valid),
      .in_new_beam          (in_new_beam),
      .in_new_index         (in_new_index),
      .in_new_restart       (in_new_restart),
      .in_swap_valid        (in_swap_valid),
      .in_swap_index        (in_swap_index),
      .turn_wt_valid        (turn_wt_valid),
      .turn_wt_beam         (turn_wt_beam),
      .turn_wt_index        (turn_wt_index),
      .turn_restart_valid   (turn_restart_valid),
      .turn_restart_beam    (turn_restart_beam),
      .turn_restart_index   (turn_restart_index),
      .turn_restart_lower   (turn_restart_lower),
      .turn_lost_valid      (turn_lost_valid),
      .turn_lost_beam       (turn_lost_beam),
      .turn_lost_first      (turn_lost_first),
      .turn_lost_last       (turn_lost_last),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .sum_valid            (sum_valid),
      .sum_ready            (out_sum_ready),
      .sum_sample           (sum_sample),
      .sum_first            (sum_first),
      .sum_last             (sum_last),
      .sum_beam             (sum_beam),
      .sum_trial            (sum_trial),
      .sum_index            (sum_index),
      .sum_restart          (sum_restart),
      .sum_cnt_sets         (sum_cnt_sets),
      .sum_cnt_drop_restart (sum_cnt_drop_restart),
      .sum_cnt_drop_swap    (sum_cnt_drop_swap),
      .sum_cnt_drop_overtake(sum_cnt_drop_overtake),
      .sum_cnt_drop_error   (sum_cnt_drop_error),
      .sum_cnt_drop_disable (sum_cnt_drop_disable),
      .sum_cnt_saturate     (sum_cnt_saturate),
      .sum_cnt_plan_err     (sum_cnt_plan_err),
      .sum_cnt_rerr         (sum_cnt_rerr),
      .sum_idle             (sum_idle)
  );

  mfb_fdmt_out u_out (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .sum_valid    (sum_valid),
      .sum_ready    (out_sum_ready),
      .sum_sample   (sum_sample),
      .sum_first    (sum_first),
      .sum_last     (sum_last),
      .sum_beam     (sum_beam),
      .sum_trial    (sum_trial),
      .sum_index    (sum_index),
      .sum_restart  (sum_restart),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .out_idle     (out_idle)
  );

  mfb_fdmt_regs u_regs (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (s_axil_awprot),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arprot        (s_axil_arprot),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .irq                  (irq),
      .regs_enable          (regs_enable),
      .regs_active_beams    (regs_active_beams),
      .regs_active_trials   (regs_active_trials),
      .regs_out_offset      (regs_out_offset),
      .regs_out_shift       (regs_out_shift),
      .regs_fill            (regs_fill),
      .regs_base            (regs_base),
      .regs_plan_we         (regs_plan_we),
      .regs_plan_table      (regs_plan_table),
      .regs_plan_entry      (regs_plan_entry),
      .regs_plan_data       (regs_plan_data),
      .regs_mask_we         (regs_mask_we),
      .regs_mask_waddr      (regs_mask_waddr),
      .regs_mask_wdata      (regs_mask_wdata),
      .regs_mask_wstrb      (regs_mask_wstrb),
      .regs_mask_re         (regs_mask_re),
      .regs_mask_raddr      (regs_mask_raddr),
      .regs_mask_swap       (regs_mask_swap),
      .in_mask_rdata        (in_mask_rdata),
      .in_mask_bank         (in_mask_bank),
      .in_swap_pending      (in_swap_pending),
      .in_idle              (in_idle),
      .tree_idle            (tree_idle),
      .turn_idle            (turn_idle),
      .sum_idle             (sum_idle),
      .out_idle             (out_idle),
      .in_cnt_spectra       (in_cnt_spectra),
      .in_cnt_restart       (in_cnt_restart),
      .in_cnt_gap           (in_cnt_gap),
      .in_cnt_short         (in_cnt_short),
      .in_cnt_long          (in_cnt_long),
      .in_cnt_range         (in_cnt_range),
      .in_cnt_discard       (in_cnt_discard),
      .in_cnt_overflow      (in_cnt_overflow),
      .tree_cnt_plan_err    (tree_cnt_plan_err),
      .turn_cnt_werr        (turn_cnt_werr),
      .sum_cnt_sets         (sum_cnt_sets),
      .sum_cnt_drop_restart (sum_cnt_drop_restart),
      .sum_cnt_drop_swap    (sum_cnt_drop_swap),
      .sum_cnt_drop_overtake(sum_cnt_drop_overtake),
      .sum_cnt_drop_error   (sum_cnt_drop_error),
      .sum_cnt_drop_disable (sum_cnt_drop_disable),
      .sum_cnt_saturate     (sum_cnt_saturate),
      .sum_cnt_plan_err     (sum_cnt_plan_err),
      .sum_cnt_rerr         (sum_cnt_rerr)
  );

endmodule

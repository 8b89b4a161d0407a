// The register file, its control and its counters, wired as in the top level
module mfb_regs_bench (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq,
    regs_enable,
    regs_active_beams,
    regs_active_trials,
    regs_bank_next,
    regs_ctx_base,
    regs_epoch,
    regs_thr_bank0,
    regs_thr_bank1,
    regs_ring_base,
    regs_ring_size,
    regs_ring_tail,
    regs_ring_reset,
    regs_flush,
    regs_coin_mode,
    regs_coin_veto,
    regs_coin_time,
    regs_coin_trial,
    regs_coin_beams,
    regs_coin_drain,
    regs_coef_wr_valid,
    regs_coef_wr_bank,
    regs_coef_wr_addr,
    regs_coef_wr_data,
    regs_coef_rd_valid,
    regs_coef_rd_bank,
    regs_coef_rd_addr,
    fir_coef_rd_data,
    ingest_bset_start,
    ingest_bset_bank,
    ingest_bank_next,
    out_set_done,
    out_set_bank,
    out_ring_head,
    out_irq_list,
    clus_flush_done,
    ingest_idle,
    ctx_idle,
    dec_idle,
    norm_idle,
    clus_idle,
    topk_idle,
    coin_idle,
    out_idle,
    ingest_cnt_short,
    ingest_cnt_long,
    ingest_cnt_range,
    ingest_cnt_order,
    ingest_cnt_missing,
    ctx_cnt_axi_err,
    ctx_cnt_absent,
    peak_cnt_cand,
    time_cnt_gap,
    time_cnt_block,
    clus_cnt_early,
    clus_cnt_carry_full,
    clus_cnt_forced,
    topk_cnt_discard,
    out_cnt_list,
    out_cnt_list_drop,
    out_cnt_cand_drop,
    out_cnt_trig,
    out_cnt_trig_drop,
    out_cnt_trig_veto,
    out_cnt_axi_err,
    coin_cnt_flag,
    coin_cnt_drop,
    coin_cnt_partial
);

  `include "mfb_defs.vh"

  input wire clk;
  input wire rst_n;

  // AXI4-Lite slave
  input wire [MFB_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [MFB_AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [MFB_AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [MFB_AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;

  // Configuration
  output wire regs_enable;
  output wire [3:0] regs_active_beams;
  output wire [10:0] regs_active_trials;
  output wire regs_bank_next;
  output wire [63:0] regs_ctx_base;
  output wire [15:0] regs_epoch;
  output wire [MFB_THR_W-1:0] regs_thr_bank0;
  output wire [MFB_THR_W-1:0] regs_thr_bank1;
  output wire [63:0] regs_ring_base;
  output wire [20:0] regs_ring_size;
  output wire [20:0] regs_ring_tail;
  output wire regs_ring_reset;
  output wire regs_flush;
  output wire [1:0] regs_coin_mode;
  output wire regs_coin_veto;
  output wire [MFB_COIN_TIME_W-1:0] regs_coin_time;
  output wire [MFB_COIN_TRIAL_W-1:0] regs_coin_trial;
  output wire [MFB_COIN_BEAMS_W-1:0] regs_coin_beams;
  output wire regs_coin_drain;

  // Coefficient window into the filter bank
  output wire regs_coef_wr_valid;
  output wire regs_coef_wr_bank;
  output wire [8:0] regs_coef_wr_addr;
  output wire [MFB_COEF_W-1:0] regs_coef_wr_data;
  output wire regs_coef_rd_valid;
  output wire regs_coef_rd_bank;
  output wire [8:0] regs_coef_rd_addr;
  input wire [MFB_COEF_W-1:0] fir_coef_rd_data;

  // Block sets, ring and drain
  input wire ingest_bset_start;
  input wire ingest_bset_bank;
  input wire ingest_bank_next;
  input wire out_set_done;
  input wire out_set_bank;
  input wire [20:0] out_ring_head;
  input wire out_irq_list;
  input wire clus_flush_done;
  input wire ingest_idle;
  input wire ctx_idle;
  input wire dec_idle;
  input wire norm_idle;
  input wire clus_idle;
  input wire topk_idle;
  input wire coin_idle;
  input wire out_idle;

  // Counter events
  input wire ingest_cnt_short;
  input wire ingest_cnt_long;
  input wire ingest_cnt_range;
  input wire ingest_cnt_order;
  input wire [10:0] ingest_cnt_missing;
  input wire ctx_cnt_axi_err;
  input wire ctx_cnt_absent;
  input wire peak_cnt_cand;
  input wire time_cnt_gap;
  input wire time_cnt_block;
  input wire clus_cnt_early;
  input wire clus_cnt_carry_full;
  input wire clus_cnt_forced;
  input wire [5:0] topk_cnt_discard;
  input wire out_cnt_list;
  input wire out_cnt_list_drop;
  input wire [7:0] out_cnt_cand_drop;
  input wire out_cnt_trig;
  input wire out_cnt_trig_drop;
  input wire out_cnt_trig_veto;
  input wire out_cnt_axi_err;
  input wire [MFB_COIN_COUNT_W-1:0] coin_cnt_flag;
  input wire [MFB_COIN_COUNT_W-1:0] coin_cnt_drop;
  input wire coin_cnt_partial;

  wire regs_enable_rise;
  wire regs_swap_request;
  wire [5:0] regs_irq_clear;
  wire [5:0] regs_irq_enable;
  wire regs_count_clear;
  wire [4:0] regs_count_index;
  wire regs_swap_pending;
  wire regs_idle;
  wire [5:0] regs_irq_status;
  wire [31:0] regs_count_value;

  mfb_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .regs_enable       (regs_enable),
      .regs_active_beams (regs_active_beams),
      .regs_active_trials(regs_active_trials),
      .regs_bank_next    (regs_bank_next),
      .regs_ctx_base     (regs_ctx_base),
      .regs_epoch        (regs_epoch),
      .regs_thr_bank0    (regs_thr_bank0),
      .regs_thr_bank1    (regs_thr_bank1),
      .regs_ring_base    (regs_ring_base),
      .regs_ring_size    (regs_ring_size),
      .regs_ring_tail    (regs_ring_tail),
      .regs_ring_reset   (regs_ring_reset),
      .regs_coin_mode    (regs_coin_mode),
      .regs_coin_veto    (regs_coin_veto),
      .regs_coin_time    (regs_coin_time),
      .regs_coin_trial   (regs_coin_trial),
      .regs_coin_beams   (regs_coin_beams),
      .regs_coef_wr_valid(regs_coef_wr_valid),
      .regs_coef_wr_bank (regs_coef_wr_bank),
      .regs_coef_wr_addr (regs_coef_wr_addr),
      .regs_coef_wr_data (regs_coef_wr_data),
      .regs_coef_rd_valid(regs_coef_rd_valid),
      .regs_coef_rd_bank (regs_coef_rd_bank),
      .regs_coef_rd_addr (regs_coef_rd_addr),
      .fir_coef_rd_data  (fir_coef_rd_data),
      .regs_enable_rise  (regs_enable_rise),
      .regs_swap_request (regs_swap_request),
      .regs_irq_clear    (regs_irq_clear),
      .regs_irq_enable   (regs_irq_enable),
      .regs_count_clear  (regs_count_clear),
      .regs_count_index  (regs_count_index),
      .regs_swap_pending (regs_swap_pending),
      .regs_idle         (regs_idle),
      .regs_irq_status   (regs_irq_status),
      .regs_count_value  (regs_count_value),
      .out_ring_head     (out_ring_head)
  );

  mfb_regs_ctrl u_regs_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_enable      (regs_enable),
      .regs_enable_rise (regs_enable_rise),
      .regs_swap_request(regs_swap_request),
      .regs_irq_clear   (regs_irq_clear),
      .regs_irq_enable  (regs_irq_enable),
      .regs_bank_next   (regs_bank_next),
      .regs_swap_pending(regs_swap_pending),
      .regs_idle        (regs_idle),
      .regs_flush       (regs_flush),
      .regs_coin_drain  (regs_coin_drain),
      .regs_irq_status  (regs_irq_status),
      .irq              (irq),
      .ingest_bset_start(ingest_bset_start),
      .ingest_bset_bank (ingest_bset_bank),
      .ingest_bank_next (ingest_bank_next),
      .out_set_done     (out_set_done),
      .out_set_bank     (out_set_bank),
      .out_irq_list     (out_irq_list),
      .clus_flush_done  (clus_flush_done),
      .ingest_idle      (ingest_idle),
      .ctx_idle         (ctx_idle),
      .dec_idle         (dec_idle),
      .norm_idle        (norm_idle),
      .clus_idle        (clus_idle),
      .topk_idle        (topk_idle),
      .coin_idle        (coin_idle),
      .out_idle         (out_idle),
      .ctx_cnt_axi_err  (ctx_cnt_axi_err),
      .time_cnt_gap     (time_cnt_gap),
      .out_cnt_list_drop(out_cnt_list_drop),
      .out_cnt_trig_drop(out_cnt_trig_drop),
      .out_cnt_axi_err  (out_cnt_axi_err)
  );

  mfb_regs_count u_regs_count (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_count_clear   (regs_count_clear),
      .regs_count_index   (regs_count_index),
      .regs_count_value   (regs_count_value),
      .ingest_cnt_short   (ingest_cnt_short),
      .ingest_cnt_long    (ingest_cnt_long),
      .ingest_cnt_range   (ingest_cnt_range),
      .ingest_cnt_order   (ingest_cnt_order),
      .ingest_cnt_missing (ingest_cnt_missing),
      .ctx_cnt_axi_err    (ctx_cnt_axi_err),
      .ctx_cnt_absent     (ctx_cnt_absent),
      .peak_cnt_cand      (peak_cnt_cand),
      .time_cnt_gap       (time_cnt_gap),
      .time_cnt_block     (time_cnt_block),
      .clus_cnt_early     (clus_cnt_early),
      .clus_cnt_carry_full(clus_cnt_carry_full),
      .clus_cnt_forced    (clus_cnt_forced),
      .topk_cnt_discard   (topk_cnt_discard),
      .out_cnt_list       (out_cnt_list),
      .out_cnt_list_drop  (out_cnt_list_drop),
      .out_cnt_cand_drop  (out_cnt_cand_drop),
      .out_cnt_trig       (out_cnt_trig),
      .out_cnt_trig_drop  (out_cnt_trig_drop),
      .out_cnt_trig_veto  (out_cnt_trig_veto),
      .out_cnt_axi_err    (out_cnt_axi_err),
      .coin_cnt_flag      (coin_cnt_flag),
      .coin_cnt_drop      (coin_cnt_drop),
      .coin_cnt_partial   (coin_cnt_partial)
  );

endmodule

// Murray-MFB matched-filter bank, top level
module mfb_top #(
    parameter AXI_ID_W = 4
) (
    input wire clk,
    input wire rst_n,

    // dedispersed series in
    input  wire [63:0] s_axis_tdata,
    input  wire [15:0] s_axis_tuser,
    input  wire        s_axis_tvalid,
    input  wire        s_axis_tlast,
    output wire        s_axis_tready,

    // context memory
    output wire [AXI_ID_W-1:0] m_axi_ctx_arid,
    output wire [        63:0] m_axi_ctx_araddr,
    output wire [         7:0] m_axi_ctx_arlen,
    output wire [         2:0] m_axi_ctx_arsize,
    output wire [         1:0] m_axi_ctx_arburst,
    output wire                m_axi_ctx_arvalid,
    input  wire                m_axi_ctx_arready,
    input  wire [AXI_ID_W-1:0] m_axi_ctx_rid,
    input  wire [       127:0] m_axi_ctx_rdata,
    input  wire [         1:0] m_axi_ctx_rresp,
    input  wire                m_axi_ctx_rlast,
    input  wire                m_axi_ctx_rvalid,
    output wire                m_axi_ctx_rready,
    output wire [AXI_ID_W-1:0] m_axi_ctx_awid,
    output wire [        63:0] m_axi_ctx_awaddr,
    output wire [         7:0] m_axi_ctx_awlen,
    output wire [         2:0] m_axi_ctx_awsize,
    output wire [         1:0] m_axi_ctx_awburst,
    output wire                m_axi_ctx_awvalid,
    input  wire                m_axi_ctx_awready,
    output wire [       127:0] m_axi_ctx_wdata,
    output wire [        15:0] m_axi_ctx_wstrb,
    output wire                m_axi_ctx_wlast,
    output wire                m_axi_ctx_wvalid,
    input  wire                m_axi_ctx_wready,
    input  wire [AXI_ID_W-1:0] m_axi_ctx_bid,
    input  wire [         1:0] m_axi_ctx_bresp,
    input  wire                m_axi_ctx_bvalid,
    output wire                m_axi_ctx_bready,

    // candidate ring, write channels only
    output wire [AXI_ID_W-1:0] m_axi_ring_awid,
    output wire [        63:0] m_axi_ring_awaddr,
    output wire [         7:0] m_axi_ring_awlen,
    output wire [         2:0] m_axi_ring_awsize,
    output wire [         1:0] m_axi_ring_awburst,
    output wire                m_axi_ring_awvalid,
    input  wire                m_axi_ring_awready,
    output wire [       127:0] m_axi_ring_wdata,
    output wire [        15:0] m_axi_ring_wstrb,
    output wire                m_axi_ring_wlast,
    output wire                m_axi_ring_wvalid,
    input  wire                m_axi_ring_wready,
    input  wire [AXI_ID_W-1:0] m_axi_ring_bid,
    input  wire [         1:0] m_axi_ring_bresp,
    input  wire                m_axi_ring_bvalid,
    output wire                m_axi_ring_bready,

    // triggers
    output wire [63:0] m_axis_trig_tdata,
    output wire        m_axis_trig_tvalid,
    output wire        m_axis_trig_tlast,
    input  wire        m_axis_trig_tready,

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

  `include "mfb_defs.vh"

  // reset
  wire                        core_rst_n;

  // configuration from the registers
  wire                        regs_enable;
  wire [                 3:0] regs_active_beams;
  wire [                10:0] regs_active_trials;
  wire                        regs_bank_next;
  wire [                63:0] regs_ctx_base;
  wire [                15:0] regs_epoch;
  wire [       MFB_THR_W-1:0] regs_thr_bank0;
  wire [       MFB_THR_W-1:0] regs_thr_bank1;
  wire [                63:0] regs_ring_base;
  wire [                20:0] regs_ring_size;
  wire [                20:0] regs_ring_tail;
  wire                        regs_ring_reset;
  wire                        regs_flush;
  wire [                 1:0] regs_coin_mode;
  wire                        regs_coin_veto;
  wire [ MFB_COIN_TIME_W-1:0] regs_coin_time;
  wire [MFB_COIN_TRIAL_W-1:0] regs_coin_trial;
  wire [MFB_COIN_BEAMS_W-1:0] regs_coin_beams;
  wire                        regs_coin_drain;
  wire                        regs_coef_wr_valid;
  wire                        regs_coef_wr_bank;
  wire [                 8:0] regs_coef_wr_addr;
  wire [      MFB_COEF_W-1:0] regs_coef_wr_data;
  wire                        regs_coef_rd_valid;
  wire                        regs_enable_rise;
  wire                        regs_swap_request;
  wire [                 5:0] regs_irq_clear;
  wire [                 5:0] regs_irq_enable;
  wire                        regs_count_clear;
  wire [                 4:0] regs_count_index;
  wire                        regs_swap_pending;
  wire                        regs_idle;
  wire [                 5:0] regs_irq_status;
  wire [                31:0] regs_count_value;
  wire                        regs_coef_rd_bank;
  wire [                 8:0] regs_coef_rd_addr;

  // ingest
  wire                        ingest_hdr_valid;
  wire                        ingest_hdr_ready;
  wire [      MFB_DESC_W-1:0] ingest_hdr_desc;
  wire                        ingest_hdr_first;
  wire                        ingest_smp_valid;
  wire                        ingest_smp_ready;
  wire [                63:0] ingest_smp_data;
  wire                        ingest_smp_pad;
  wire                        ingest_smp_last;
  wire                        ingest_smp_short;
  wire                        ingest_bset_start;
  wire                        ingest_bset_bank;
  wire                        ingest_bank_next;
  wire                        ingest_cnt_short;
  wire                        ingest_cnt_long;
  wire                        ingest_cnt_range;
  wire                        ingest_cnt_order;
  wire [                10:0] ingest_cnt_missing;
  wire                        ingest_idle;

  // context manager
  wire                        ctx_ld_valid;
  wire                        ctx_ld_bank;
  wire [  MFB_CTX_BEAT_W-1:0] ctx_ld_beat;
  wire [  MFB_CTX_DATA_W-1:0] ctx_ld_data;
  wire                        ctx_wb_valid;
  wire                        ctx_wb_bank;
  wire [  MFB_CTX_BEAT_W-1:0] ctx_wb_beat;
  wire                        ctx_chk_valid;
  wire                        ctx_chk_bank;
  wire [                63:0] ctx_chk_index;
  wire                        ctx_chk_present;
  wire                        ctx_chk_first;
  wire                        ctx_ser_valid;
  wire                        ctx_ser_ready;
  wire [      MFB_DESC_W-1:0] ctx_ser_desc;
  wire                        ctx_ser_bank;
  wire                        ctx_cnt_axi_err;
  wire                        ctx_cnt_absent;
  wire                        ctx_idle;

  // decimator and scheduler
  wire                        dec_slot_valid;
  wire [     MFB_LEVEL_W-1:0] dec_slot_level;
  wire [       MFB_POS_W-1:0] dec_slot_pos;
  wire                        dec_slot_first;
  wire                        dec_slot_last;
  wire                        dec_slot_bank;
  wire [      MFB_DESC_W-1:0] dec_slot_desc;
  wire                        dec_slot_short;
  wire                        dec_slot_pad;
  wire [     MFB_LSAMP_W-1:0] dec_slot_data;
  wire                        dec_idle;

  // normalizer
  wire                        norm_slot_valid;
  wire [     MFB_LEVEL_W-1:0] norm_slot_level;
  wire [       MFB_POS_W-1:0] norm_slot_pos;
  wire                        norm_slot_first;
  wire                        norm_slot_last;
  wire                        norm_slot_bank;
  wire [      MFB_DESC_W-1:0] norm_slot_desc;
  wire                        norm_slot_short;
  wire [      MFB_NORM_W-1:0] norm_slot_data;
  wire [  MFB_CTX_DATA_W-1:0] norm_wb_data;
  wire                        norm_retire_valid;
  wire                        norm_retire_bank;
  wire                        norm_idle;

  // filter bank
  wire                        fir_slot_valid;
  wire [     MFB_LEVEL_W-1:0] fir_slot_level;
  wire [       MFB_POS_W-1:0] fir_slot_pos;
  wire                        fir_slot_first;
  wire                        fir_slot_last;
  wire                        fir_slot_bank;
  wire [      MFB_DESC_W-1:0] fir_slot_desc;
  wire                        fir_slot_short;
  wire [         MFB_Y_W-1:0] fir_slot_y;
  wire [       MFB_GDV_W-1:0] fir_slot_gd;
  wire [  MFB_CTX_DATA_W-1:0] fir_wb_data;
  wire                        fir_retire_valid;
  wire                        fir_retire_bank;
  wire [      MFB_COEF_W-1:0] fir_coef_rd_data;

  // template selector
  wire                        sel_slot_valid;
  wire [     MFB_LEVEL_W-1:0] sel_slot_level;
  wire [       MFB_POS_W-1:0] sel_slot_pos;
  wire                        sel_slot_first;
  wire                        sel_slot_last;
  wire                        sel_slot_bank;
  wire [      MFB_DESC_W-1:0] sel_slot_desc;
  wire                        sel_slot_short;
  wire [         MFB_Y_W-1:0] sel_slot_y;
  wire [       MFB_GDV_W-1:0] sel_slot_gd;
  wire [       MFB_SNR_W-1:0] sel_slot_best;
  wire [      MFB_TMPL_W-1:0] sel_slot_best_k;

  // peak detector
  wire                        peak_slot_valid;
  wire [     MFB_LEVEL_W-1:0] peak_slot_level;
  wire [       MFB_POS_W-1:0] peak_slot_pos;
  wire                        peak_slot_first;
  wire                        peak_slot_last;
  wire                        peak_slot_bank;
  wire [      MFB_DESC_W-1:0] peak_slot_desc;
  wire                        peak_slot_short;
  wire                        peak_cand_valid;
  wire [     MFB_LEVEL_W-1:0] peak_cand_level;
  wire [    MFB_OFFSET_W-1:0] peak_cand_offset;
  wire [      MFB_FRAC_W-1:0] peak_cand_frac;
  wire [      MFB_TMPL_W-1:0] peak_cand_tmpl;
  wire [       MFB_SNR_W-1:0] peak_cand_snr;
  wire [        MFB_GD_W-1:0] peak_cand_gd;
  wire [      MFB_TAUS_W-1:0] peak_cand_taus;
  wire [      MFB_TAU8_W-1:0] peak_cand_tau8;
  wire                        peak_cand_sat;
  wire                        fir_slot_sat;
  wire                        sel_slot_sat;
  wire [  MFB_CTX_DATA_W-1:0] peak_wb_data;
  wire                        peak_retire_valid;
  wire                        peak_retire_bank;
  wire                        peak_cnt_cand;

  // time of arrival
  wire                        time_verdict_valid;
  wire [                 1:0] time_verdict;
  wire                        time_ev_valid;
  wire [        MFB_EV_W-1:0] time_ev_data;
  wire                        time_slot_done;
  wire [  MFB_CTX_DATA_W-1:0] time_wb_data;
  wire                        time_retire_valid;
  wire                        time_retire_bank;
  wire                        time_cnt_gap;
  wire                        time_cnt_block;

  // clustering
  wire [                 6:0] clus_fifo_free;
  wire                        clus_out_valid;
  wire                        clus_out_ready;
  wire [       MFB_REC_W-1:0] clus_out_rec;
  wire                        clus_out_end;
  wire                        clus_flush_done;
  wire                        clus_cnt_early;
  wire                        clus_cnt_carry_full;
  wire                        clus_cnt_forced;
  wire                        clus_idle;

  // top-K
  wire                        topk_lst_valid;
  wire                        topk_lst_ready;
  wire [       MFB_REC_W-1:0] topk_lst_rec;
  wire                        topk_lst_first;
  wire                        topk_lst_last;
  wire [                 5:0] topk_cnt_discard;
  wire                        topk_idle;

  // coincidence
  wire                        coin_lst_valid;
  wire                        coin_lst_ready;
  wire [       MFB_REC_W-1:0] coin_lst_rec;
  wire                        coin_lst_first;
  wire                        coin_lst_last;
  wire                        coin_trg_valid;
  wire [      MFB_TRIG_W-1:0] coin_trg_rec;
  wire                        coin_trg_bank;
  wire                        coin_trg_veto;
  wire [MFB_COIN_COUNT_W-1:0] coin_cnt_flag;
  wire [MFB_COIN_COUNT_W-1:0] coin_cnt_drop;
  wire                        coin_cnt_partial;
  wire                        coin_idle;

  // ring and triggers
  wire [                20:0] out_ring_head;
  wire                        out_set_done;
  wire                        out_set_bank;
  wire                        out_irq_list;
  wire                        out_cnt_list;
  wire                        out_cnt_list_drop;
  wire [                 7:0] out_cnt_cand_drop;
  wire                        out_cnt_trig;
  wire                        out_cnt_trig_drop;
  wire                        out_cnt_trig_veto;
  wire                        out_cnt_axi_err;
  wire                        out_idle;

  mfb_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(core_rst_n)
  );

  mfb_ingest u_ingest (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tuser      (s_axis_tuser),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tlast      (s_axis_tlast),
      .s_axis_tready     (s_axis_tready),
      .regs_enable       (regs_enable),
      .regs_active_beams (regs_active_beams),
      .regs_active_trials(regs_active_trials),
      .regs_bank_next    (regs_bank_next),
      .regs_flush        (regs_flush),
      .ingest_hdr_valid  (ingest_hdr_valid),
      .ingest_hdr_ready  (ingest_hdr_ready),
      .ingest_hdr_desc   (ingest_hdr_desc),
      .ingest_hdr_first  (ingest_hdr_first),
      .ingest_smp_valid  (ingest_smp_valid),
      .ingest_smp_ready  (ingest_smp_ready),
      .ingest_smp_data   (ingest_smp_data),
      .ingest_smp_pad    (ingest_smp_pad),
      .ingest_smp_last   (ingest_smp_last),
      .ingest_smp_short  (ingest_smp_short),
      .ingest_bset_start (ingest_bset_start),
      .ingest_bset_bank  (ingest_bset_bank),
      .ingest_bank_next  (ingest_bank_next),
      .ingest_cnt_short  (ingest_cnt_short),
      .ingest_cnt_long   (ingest_cnt_long),
      .ingest_cnt_range  (ingest_cnt_range),
      .ingest_cnt_order  (ingest_cnt_order),
      .ingest_cnt_missing(ingest_cnt_missing),
      .ingest_idle       (ingest_idle)
  );

  mfb_ctx #(
      .AXI_ID_W(AXI_ID_W)
  ) u_ctx (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .regs_ctx_base     (regs_ctx_base),
      .regs_epoch        (regs_epoch),
      .ingest_hdr_valid  (ingest_hdr_valid),
      .ingest_hdr_ready  (ingest_hdr_ready),
      .ingest_hdr_desc   (ingest_hdr_desc),
      .ingest_hdr_first  (ingest_hdr_first),
      .m_axi_ctx_arid    (m_axi_ctx_arid),
      .m_axi_ctx_araddr  (m_axi_ctx_araddr),
      .m_axi_ctx_arlen   (m_axi_ctx_arlen),
      .m_axi_ctx_arsize  (m_axi_ctx_arsize),
      .m_axi_ctx_arburst (m_axi_ctx_arburst),
      .m_axi_ctx_arvalid (m_axi_ctx_arvalid),
      .m_axi_ctx_arready (m_axi_ctx_arready),
      .m_axi_ctx_rid     (m_axi_ctx_rid),
      .m_axi_ctx_rdata   (m_axi_ctx_rdata),
      .m_axi_ctx_rresp   (m_axi_ctx_rresp),
      .m_axi_ctx_rlast   (m_axi_ctx_rlast),
      .m_axi_ctx_rvalid  (m_axi_ctx_rvalid),
      .m_axi_ctx_rready  (m_axi_ctx_rready),
      .m_axi_ctx_awid    (m_axi_ctx_awid),
      .m_axi_ctx_awaddr  (m_axi_ctx_awaddr),
      .m_axi_ctx_awlen   (m_axi_ctx_awlen),
      .m_axi_ctx_awsize  (m_axi_ctx_awsize),
      .m_axi_ctx_awburst (m_axi_ctx_awburst),
      .m_axi_ctx_awvalid (m_axi_ctx_awvalid),
      .m_axi_ctx_awready (m_axi_ctx_awready),
      .m_axi_ctx_wdata   (m_axi_ctx_wdata),
      .m_axi_ctx_wstrb   (m_axi_ctx_wstrb),
      .m_axi_ctx_wlast   (m_axi_ctx_wlast),
      .m_axi_ctx_wvalid  (m_axi_ctx_wvalid),
      .m_axi_ctx_wready  (m_axi_ctx_wready),
      .m_axi_ctx_bid     (m_axi_ctx_bid),
      .m_axi_ctx_bresp   (m_axi_ctx_bresp),
      .m_axi_ctx_bvalid  (m_axi_ctx_bvalid),
      .m_axi_ctx_bready  (m_axi_ctx_bready),
      .ctx_ld_valid      (ctx_ld_valid),
      .ctx_ld_bank       (ctx_ld_bank),
      .ctx_ld_beat       (ctx_ld_beat),
      .ctx_ld_data       (ctx_ld_data),
      .ctx_chk_valid     (ctx_chk_valid),
      .ctx_chk_bank      (ctx_chk_bank),
      .ctx_chk_index     (ctx_chk_index),
      .ctx_chk_present   (ctx_chk_present),
      .ctx_chk_first     (ctx_chk_first),
      .time_verdict_valid(time_verdict_valid),
      .time_verdict      (time_verdict),
      .ctx_ser_valid     (ctx_ser_valid),
      .ctx_ser_ready     (ctx_ser_ready),
      .ctx_ser_desc      (ctx_ser_desc),
      .ctx_ser_bank      (ctx_ser_bank),
      .norm_retire_valid (norm_retire_valid),
      .norm_retire_bank  (norm_retire_bank),
      .fir_retire_valid  (fir_retire_valid),
      .fir_retire_bank   (fir_retire_bank),
      .peak_retire_valid (peak_retire_valid),
      .peak_retire_bank  (peak_retire_bank),
      .time_retire_valid (time_retire_valid),
      .time_retire_bank  (time_retire_bank),
      .ctx_wb_valid      (ctx_wb_valid),
      .ctx_wb_bank       (ctx_wb_bank),
      .ctx_wb_beat       (ctx_wb_beat),
      .norm_wb_data      (norm_wb_data),
      .fir_wb_data       (fir_wb_data),
      .peak_wb_data      (peak_wb_data),
      .time_wb_data      (time_wb_data),
      .ctx_cnt_axi_err   (ctx_cnt_axi_err),
      .ctx_cnt_absent    (ctx_cnt_absent),
      .ctx_idle          (ctx_idle)
  );

  mfb_dec u_dec (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .ingest_smp_valid(ingest_smp_valid),
      .ingest_smp_ready(ingest_smp_ready),
      .ingest_smp_data (ingest_smp_data),
      .ingest_smp_pad  (ingest_smp_pad),
      .ingest_smp_last (ingest_smp_last),
      .ingest_smp_short(ingest_smp_short),
      .ctx_ser_valid   (ctx_ser_valid),
      .ctx_ser_ready   (ctx_ser_ready),
      .ctx_ser_desc    (ctx_ser_desc),
      .ctx_ser_bank    (ctx_ser_bank),
      .clus_fifo_free  (clus_fifo_free),
      .time_slot_done  (time_slot_done),
      .dec_slot_valid  (dec_slot_valid),
      .dec_slot_level  (dec_slot_level),
      .dec_slot_pos    (dec_slot_pos),
      .dec_slot_first  (dec_slot_first),
      .dec_slot_last   (dec_slot_last),
      .dec_slot_bank   (dec_slot_bank),
      .dec_slot_desc   (dec_slot_desc),
      .dec_slot_short  (dec_slot_short),
      .dec_slot_pad    (dec_slot_pad),
      .dec_slot_data   (dec_slot_data),
      .dec_idle        (dec_idle)
  );

  mfb_norm u_norm (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .regs_thr_bank0   (regs_thr_bank0),
      .regs_thr_bank1   (regs_thr_bank1),
      .dec_slot_valid   (dec_slot_valid),
      .dec_slot_level   (dec_slot_level),
      .dec_slot_pos     (dec_slot_pos),
      .dec_slot_first   (dec_slot_first),
      .dec_slot_last    (dec_slot_last),
      .dec_slot_bank    (dec_slot_bank),
      .dec_slot_desc    (dec_slot_desc),
      .dec_slot_short   (dec_slot_short),
      .dec_slot_pad     (dec_slot_pad),
      .dec_slot_data    (dec_slot_data),
      .ctx_ld_valid     (ctx_ld_valid),
      .ctx_ld_bank      (ctx_ld_bank),
      .ctx_ld_beat      (ctx_ld_beat),
      .ctx_ld_data      (ctx_ld_data),
      .ctx_wb_valid     (ctx_wb_valid),
      .ctx_wb_bank      (ctx_wb_bank),
      .ctx_wb_beat      (ctx_wb_beat),
      .norm_wb_data     (norm_wb_data),
      .norm_retire_valid(norm_retire_valid),
      .norm_retire_bank (norm_retire_bank),
      .norm_slot_valid  (norm_slot_valid),
      .norm_slot_level  (norm_slot_level),
      .norm_slot_pos    (norm_slot_pos),
      .norm_slot_first  (norm_slot_first),
      .norm_slot_last   (norm_slot_last),
      .norm_slot_bank   (norm_slot_bank),
      .norm_slot_desc   (norm_slot_desc),
      .norm_slot_short  (norm_slot_short),
      .norm_slot_data   (norm_slot_data),
      .norm_idle        (norm_idle)
  );

  mfb_fir u_fir (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .regs_coef_wr_valid(regs_coef_wr_valid),
      .regs_coef_wr_bank (regs_coef_wr_bank),
      .regs_coef_wr_addr (regs_coef_wr_addr),
      .regs_coef_wr_data (regs_coef_wr_data),
      .regs_coef_rd_valid(regs_coef_rd_valid),
      .regs_coef_rd_bank (regs_coef_rd_bank),
      .regs_coef_rd_addr (regs_coef_rd_addr),
      .fir_coef_rd_data  (fir_coef_rd_data),
      .norm_slot_valid   (norm_slot_valid),
      .norm_slot_level   (norm_slot_level),
      .norm_slot_pos     (norm_slot_pos),
      .norm_slot_first   (norm_slot_first),
      .norm_slot_last    (norm_slot_last),
      .norm_slot_bank    (norm_slot_bank),
      .norm_slot_desc    (norm_slot_desc),
      .norm_slot_short   (norm_slot_short),
      .norm_slot_data    (norm_slot_data),
      .ctx_ld_valid      (ctx_ld_valid),
      .ctx_ld_bank       (ctx_ld_bank),
      .ctx_ld_beat       (ctx_ld_beat),
      .ctx_ld_data       (ctx_ld_data),
      .ctx_wb_valid      (ctx_wb_valid),
      .ctx_wb_bank       (ctx_wb_bank),
      .ctx_wb_beat       (ctx_wb_beat),
      .fir_wb_data       (fir_wb_data),
      .fir_retire_valid  (fir_retire_valid),
      .fir_retire_bank   (fir_retire_bank),
      .fir_slot_valid    (fir_slot_valid),
      .fir_slot_level    (fir_slot_level),
      .fir_slot_pos      (fir_slot_pos),
      .fir_slot_first    (fir_slot_first),
      .fir_slot_last     (fir_slot_last),
      .fir_slot_bank     (fir_slot_bank),
      .fir_slot_desc     (fir_slot_desc),
      .fir_slot_short    (fir_slot_short),
      .fir_slot_y        (fir_slot_y),
      .fir_slot_gd       (fir_slot_gd),
      .fir_slot_sat      (fir_slot_sat)
  );

  mfb_sel u_sel (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .fir_slot_valid (fir_slot_valid),
      .fir_slot_level (fir_slot_level),
      .fir_slot_pos   (fir_slot_pos),
      .fir_slot_first (fir_slot_first),
      .fir_slot_last  (fir_slot_last),
      .fir_slot_bank  (fir_slot_bank),
      .fir_slot_desc  (fir_slot_desc),
      .fir_slot_short (fir_slot_short),
      .fir_slot_y     (fir_slot_y),
      .fir_slot_gd    (fir_slot_gd),
      .fir_slot_sat   (fir_slot_sat),
      .sel_slot_valid (sel_slot_valid),
      .sel_slot_level (sel_slot_level),
      .sel_slot_pos   (sel_slot_pos),
      .sel_slot_first (sel_slot_first),
      .sel_slot_last  (sel_slot_last),
      .sel_slot_bank  (sel_slot_bank),
      .sel_slot_desc  (sel_slot_desc),
      .sel_slot_short (sel_slot_short),
      .sel_slot_y     (sel_slot_y),
      .sel_slot_gd    (sel_slot_gd),
      .sel_slot_best  (sel_slot_best),
      .sel_slot_best_k(sel_slot_best_k),
      .sel_slot_sat   (sel_slot_sat)
  );

  mfb_peak u_peak (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .regs_thr_bank0   (regs_thr_bank0),
      .regs_thr_bank1   (regs_thr_bank1),
      .sel_slot_valid   (sel_slot_valid),
      .sel_slot_level   (sel_slot_level),
      .sel_slot_pos     (sel_slot_pos),
      .sel_slot_first   (sel_slot_first),
      .sel_slot_last    (sel_slot_last),
      .sel_slot_bank    (sel_slot_bank),
      .sel_slot_desc    (sel_slot_desc),
      .sel_slot_short   (sel_slot_short),
      .sel_slot_y       (sel_slot_y),
      .sel_slot_gd      (sel_slot_gd),
      .sel_slot_best    (sel_slot_best),
      .sel_slot_best_k  (sel_slot_best_k),
      .sel_slot_sat     (sel_slot_sat),
      .ctx_ld_valid     (ctx_ld_valid),
      .ctx_ld_bank      (ctx_ld_bank),
      .ctx_ld_beat      (ctx_ld_beat),
      .ctx_ld_data      (ctx_ld_data),
      .ctx_wb_valid     (ctx_wb_valid),
      .ctx_wb_bank      (ctx_wb_bank),
      .ctx_wb_beat      (ctx_wb_beat),
      .peak_wb_data     (peak_wb_data),
      .peak_retire_valid(peak_retire_valid),
      .peak_retire_bank (peak_retire_bank),
      .peak_slot_valid  (peak_slot_valid),
      .peak_slot_level  (peak_slot_level),
      .peak_slot_pos    (peak_slot_pos),
      .peak_slot_first  (peak_slot_first),
      .peak_slot_last   (peak_slot_last),
      .peak_slot_bank   (peak_slot_bank),
      .peak_slot_desc   (peak_slot_desc),
      .peak_slot_short  (peak_slot_short),
      .peak_cand_valid  (peak_cand_valid),
      .peak_cand_level  (peak_cand_level),
      .peak_cand_offset (peak_cand_offset),
      .peak_cand_frac   (peak_cand_frac),
      .peak_cand_tmpl   (peak_cand_tmpl),
      .peak_cand_snr    (peak_cand_snr),
      .peak_cand_gd     (peak_cand_gd),
      .peak_cand_taus   (peak_cand_taus),
      .peak_cand_tau8   (peak_cand_tau8),
      .peak_cand_sat    (peak_cand_sat),
      .peak_cnt_cand    (peak_cnt_cand)
  );

  mfb_time u_time (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .ctx_chk_valid     (ctx_chk_valid),
      .ctx_chk_bank      (ctx_chk_bank),
      .ctx_chk_index     (ctx_chk_index),
      .ctx_chk_present   (ctx_chk_present),
      .ctx_chk_first     (ctx_chk_first),
      .time_verdict_valid(time_verdict_valid),
      .time_verdict      (time_verdict),
      .ctx_ld_valid      (ctx_ld_valid),
      .ctx_ld_bank       (ctx_ld_bank),
      .ctx_ld_beat       (ctx_ld_beat),
      .ctx_ld_data       (ctx_ld_data),
      .ctx_wb_valid      (ctx_wb_valid),
      .ctx_wb_bank       (ctx_wb_bank),
      .ctx_wb_beat       (ctx_wb_beat),
      .time_wb_data      (time_wb_data),
      .time_retire_valid (time_retire_valid),
      .time_retire_bank  (time_retire_bank),
      .peak_slot_valid   (peak_slot_valid),
      .peak_slot_level   (peak_slot_level),
      .peak_slot_pos     (peak_slot_pos),
      .peak_slot_first   (peak_slot_first),
      .peak_slot_last    (peak_slot_last),
      .peak_slot_bank    (peak_slot_bank),
      .peak_slot_desc    (peak_slot_desc),
      .peak_slot_short   (peak_slot_short),
      .peak_cand_valid   (peak_cand_valid),
      .peak_cand_level   (peak_cand_level),
      .peak_cand_offset  (peak_cand_offset),
      .peak_cand_frac    (peak_cand_frac),
      .peak_cand_tmpl    (peak_cand_tmpl),
      .peak_cand_snr     (peak_cand_snr),
      .peak_cand_gd      (peak_cand_gd),
      .peak_cand_taus    (peak_cand_taus),
      .peak_cand_tau8    (peak_cand_tau8),
      .peak_cand_sat     (peak_cand_sat),
      .time_ev_valid     (time_ev_valid),
      .time_ev_data      (time_ev_data),
      .time_slot_done    (time_slot_done),
      .time_cnt_gap      (time_cnt_gap),
      .time_cnt_block    (time_cnt_block)
  );

  mfb_clus u_clus (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .regs_thr_bank0     (regs_thr_bank0),
      .regs_thr_bank1     (regs_thr_bank1),
      .regs_flush         (regs_flush),
      .time_ev_valid      (time_ev_valid),
      .time_ev_data       (time_ev_data),
      .clus_fifo_free     (clus_fifo_free),
      .clus_out_valid     (clus_out_valid),
      .clus_out_ready     (clus_out_ready),
      .clus_out_rec       (clus_out_rec),
      .clus_out_end       (clus_out_end),
      .clus_flush_done    (clus_flush_done),
      .clus_cnt_early     (clus_cnt_early),
      .clus_cnt_carry_full(clus_cnt_carry_full),
      .clus_cnt_forced    (clus_cnt_forced),
      .clus_idle          (clus_idle)
  );

  mfb_topk u_topk (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .clus_out_valid  (clus_out_valid),
      .clus_out_ready  (clus_out_ready),
      .clus_out_rec    (clus_out_rec),
      .clus_out_end    (clus_out_end),
      .topk_lst_valid  (topk_lst_valid),
      .topk_lst_ready  (topk_lst_ready),
      .topk_lst_rec    (topk_lst_rec),
      .topk_lst_first  (topk_lst_first),
      .topk_lst_last   (topk_lst_last),
      .topk_cnt_discard(topk_cnt_discard),
      .topk_idle       (topk_idle)
  );

  mfb_coin u_coin (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .regs_coin_mode   (regs_coin_mode),
      .regs_coin_veto   (regs_coin_veto),
      .regs_coin_time   (regs_coin_time),
      .regs_coin_trial  (regs_coin_trial),
      .regs_coin_beams  (regs_coin_beams),
      .regs_active_beams(regs_active_beams),
      .regs_idle        (regs_idle),
      .regs_coin_drain  (regs_coin_drain),
      .topk_lst_valid   (topk_lst_valid),
      .topk_lst_ready   (topk_lst_ready),
      .topk_lst_rec     (topk_lst_rec),
      .topk_lst_first   (topk_lst_first),
      .topk_lst_last    (topk_lst_last),
      .coin_lst_valid   (coin_lst_valid),
      .coin_lst_ready   (coin_lst_ready),
      .coin_lst_rec     (coin_lst_rec),
      .coin_lst_first   (coin_lst_first),
      .coin_lst_last    (coin_lst_last),
      .coin_trg_valid   (coin_trg_valid),
      .coin_trg_rec     (coin_trg_rec),
      .coin_trg_bank    (coin_trg_bank),
      .coin_trg_veto    (coin_trg_veto),
      .coin_cnt_flag    (coin_cnt_flag),
      .coin_cnt_drop    (coin_cnt_drop),
      .coin_cnt_partial (coin_cnt_partial),
      .coin_idle        (coin_idle)
  );

  mfb_out #(
      .AXI_ID_W(AXI_ID_W)
  ) u_out (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .regs_ring_base    (regs_ring_base),
      .regs_ring_size    (regs_ring_size),
      .regs_ring_tail    (regs_ring_tail),
      .regs_ring_reset   (regs_ring_reset),
      .regs_thr_bank0    (regs_thr_bank0),
      .regs_thr_bank1    (regs_thr_bank1),
      .regs_coin_mode    (regs_coin_mode),
      .coin_lst_valid    (coin_lst_valid),
      .coin_lst_ready    (coin_lst_ready),
      .coin_lst_rec      (coin_lst_rec),
      .coin_lst_first    (coin_lst_first),
      .coin_lst_last     (coin_lst_last),
      .coin_trg_valid    (coin_trg_valid),
      .coin_trg_rec      (coin_trg_rec),
      .coin_trg_bank     (coin_trg_bank),
      .coin_trg_veto     (coin_trg_veto),
      .m_axi_ring_awid   (m_axi_ring_awid),
      .m_axi_ring_awaddr (m_axi_ring_awaddr),
      .m_axi_ring_awlen  (m_axi_ring_awlen),
      .m_axi_ring_awsize (m_axi_ring_awsize),
      .m_axi_ring_awburst(m_axi_ring_awburst),
      .m_axi_ring_awvalid(m_axi_ring_awvalid),
      .m_axi_ring_awready(m_axi_ring_awready),
      .m_axi_ring_wdata  (m_axi_ring_wdata),
      .m_axi_ring_wstrb  (m_axi_ring_wstrb),
      .m_axi_ring_wlast  (m_axi_ring_wlast),
      .m_axi_ring_wvalid (m_axi_ring_wvalid),
      .m_axi_ring_wready (m_axi_ring_wready),
      .m_axi_ring_bid    (m_axi_ring_bid),
      .m_axi_ring_bresp  (m_axi_ring_bresp),
      .m_axi_ring_bvalid (m_axi_ring_bvalid),
      .m_axi_ring_bready (m_axi_ring_bready),
      .m_axis_trig_tdata (m_axis_trig_tdata),
      .m_axis_trig_tvalid(m_axis_trig_tvalid),
      .m_axis_trig_tlast (m_axis_trig_tlast),
      .m_axis_trig_tready(m_axis_trig_tready),
      .out_ring_head     (out_ring_head),
      .out_set_done      (out_set_done),
      .out_set_bank      (out_set_bank),
      .out_irq_list      (out_irq_list),
      .out_cnt_list      (out_cnt_list),
      .out_cnt_list_drop (out_cnt_list_drop),
      .out_cnt_cand_drop (out_cnt_cand_drop),
      .out_cnt_trig      (out_cnt_trig),
      .out_cnt_trig_drop (out_cnt_trig_drop),
      .out_cnt_trig_veto (out_cnt_trig_veto),
      .out_cnt_axi_err   (out_cnt_axi_err),
      .out_idle          (out_idle)
  );

  mfb_regs u_regs (
      .clk               (clk),
      .rst_n             (core_rst_n),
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

  // bank swaps, drain and interrupts
  mfb_regs_ctrl u_regs_ctrl (
      .clk              (clk),
      .rst_n            (core_rst_n),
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

  // counters
  mfb_regs_count u_regs_count (
      .clk                (clk),
      .rst_n              (core_rst_n),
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

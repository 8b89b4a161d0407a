// Checkers of the register file and the ring writer
bind mfb_regs mfb_regs_checker u_regs_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .regs_bank_next    (regs_bank_next),
    .regs_coef_wr_valid(regs_coef_wr_valid),
    .regs_coef_wr_bank (regs_coef_wr_bank),
    .swap_pending      (regs_swap_pending),
    .idle              (regs_idle)
);

bind mfb_regs_ctrl mfb_regs_ctrl_checker u_regs_ctrl_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_bank_next   (regs_bank_next),
    .regs_swap_pending(regs_swap_pending),
    .ingest_bset_start(ingest_bset_start),
    .ingest_bset_bank (ingest_bset_bank),
    .ingest_bank_next (ingest_bank_next),
    .sets_open_0      (sets_open[0]),
    .sets_open_1      (sets_open[1])
);

bind mfb_out mfb_out_checker u_out_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_ring_base    (regs_ring_base),
    .regs_ring_size    (regs_ring_size),
    .regs_ring_tail    (regs_ring_tail),
    .topk_lst_valid    (topk_lst_valid),
    .topk_lst_ready    (topk_lst_ready),
    .topk_lst_rec      (topk_lst_rec),
    .topk_lst_first    (topk_lst_first),
    .topk_lst_last     (topk_lst_last),
    .m_axi_ring_awaddr (m_axi_ring_awaddr),
    .m_axi_ring_awlen  (m_axi_ring_awlen),
    .m_axi_ring_awsize (m_axi_ring_awsize),
    .m_axi_ring_awvalid(m_axi_ring_awvalid),
    .m_axi_ring_awready(m_axi_ring_awready),
    .m_axi_ring_wdata  (m_axi_ring_wdata),
    .m_axi_ring_wlast  (m_axi_ring_wlast),
    .m_axi_ring_wvalid (m_axi_ring_wvalid),
    .m_axi_ring_wready (m_axi_ring_wready),
    .m_axi_ring_bvalid (m_axi_ring_bvalid),
    .m_axi_ring_bready (m_axi_ring_bready),
    .m_axis_trig_tdata (m_axis_trig_tdata),
    .m_axis_trig_tvalid(m_axis_trig_tvalid),
    .m_axis_trig_tlast (m_axis_trig_tlast),
    .m_axis_trig_tready(m_axis_trig_tready),
    .out_ring_head     (out_ring_head)
);

// Checkers of the FDMT front end's registers and counters
bind mfb_fdmt_regs mfb_fdmt_regs_checker u_regs_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axil_awaddr     (s_axil_awaddr),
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
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .irq               (irq),
    .regs_enable       (regs_enable),
    .regs_active_beams (regs_active_beams),
    .regs_active_trials(regs_active_trials),
    .regs_out_offset   (regs_out_offset),
    .regs_out_shift    (regs_out_shift),
    .regs_fill         (regs_fill),
    .regs_base         (regs_base),
    .regs_plan_we      (regs_plan_we),
    .regs_mask_we      (regs_mask_we),
    .regs_mask_re      (regs_mask_re),
    .regs_mask_swap    (regs_mask_swap),
    .in_swap_pending   (in_swap_pending),
    .idle              (idle),
    .plan_fits         (plan_fits),
    .irq_status        (irq_status),
    .irq_enable        (irq_enable),
    .irq_set           (irq_set),
    .counter_clear     (counter_clear),
    .count_step        (count_step)
);

bind mfb_fdmt_regs_count mfb_fdmt_regs_count_checker #(
    .STEP_W(STEP_W)
) u_count_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .count_clear(count_clear),
    .count_step (count_step),
    .count_index(count_index),
    .count_value(count_value)
);

// Checker of the FDMT front end's output framing
bind mfb_fdmt_out mfb_fdmt_out_checker u_out_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .sum_valid    (sum_valid),
    .sum_ready    (sum_ready),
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
    .out_idle     (out_idle),
    .count        (count)
);

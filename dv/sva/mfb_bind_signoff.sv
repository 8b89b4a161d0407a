// Checkers added at sign-off
bind mfb_out mfb_out_ring_checker u_out_ring_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .regs_ring_size(regs_ring_size),
    .regs_ring_tail(regs_ring_tail),
    .out_ring_head (out_ring_head)
);

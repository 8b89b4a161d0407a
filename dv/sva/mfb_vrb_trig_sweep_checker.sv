// Window sweep checks: the delay table port, the banks and the output buffer
module mfb_vrb_trig_sweep_checker (
    clk,
    rst_n,
    regs_delay_we,
    regs_delay_re,
    sweep_read,
    sweep_take,
    sweep_next_bank,
    sweep_pending,
    win_out_valid,
    win_out_bank,
    win_skid_valid
);

  input logic clk;
  input logic rst_n;
  input logic regs_delay_we;
  input logic regs_delay_re;
  input logic sweep_read;
  input logic sweep_take;
  input logic sweep_next_bank;
  input logic [1:0] sweep_pending;
  input logic win_out_valid;
  input logic win_out_bank;
  input logic win_skid_valid;

  // The table has one port, and a sweep read must never meet a register access
  a_delay_port_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_read |-> !regs_delay_we && !regs_delay_re);

  // A bank is refilled only once its dump's last item has been taken
  a_bank_free_on_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_take |-> !sweep_pending[sweep_next_bank]);

  a_out_bank_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    win_out_valid |-> sweep_pending[win_out_bank]);

  // Output buffer
  a_skid_behind_out :
  assert property (@(posedge clk) disable iff (!rst_n) win_skid_valid |-> win_out_valid);

endmodule

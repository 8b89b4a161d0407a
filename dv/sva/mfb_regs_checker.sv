// Register file checks: AXI4-Lite handshakes, one response per request, and bank rules
module mfb_regs_checker (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    regs_bank_next,
    regs_coef_wr_valid,
    regs_coef_wr_bank,
    swap_pending,
    idle,
    regs_coin_mode,
    regs_coin_veto,
    regs_coin_time,
    regs_coin_trial,
    regs_coin_beams
);

`include "mfb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic s_axil_arvalid;
  input logic s_axil_arready;
  input logic [31:0] s_axil_rdata;
  input logic [1:0] s_axil_rresp;
  input logic s_axil_rvalid;
  input logic s_axil_rready;
  input logic regs_bank_next;
  input logic regs_coef_wr_valid;
  input logic regs_coef_wr_bank;
  input logic swap_pending;
  input logic idle;
  input logic [1:0] regs_coin_mode;
  input logic regs_coin_veto;
  input logic [MFB_COIN_TIME_W-1:0] regs_coin_time;
  input logic [MFB_COIN_TRIAL_W-1:0] regs_coin_trial;
  input logic [MFB_COIN_BEAMS_W-1:0] regs_coin_beams;

  // The inputs may toggle at random before the first reset, so nothing is checked until
  // one has been seen.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Responses hold until taken
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("write response changed before it was taken");

  assert property (s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp))
  else $error("read response changed before it was taken");

  // The coefficient window only ever writes the inactive bank
  assert property (regs_coef_wr_valid |-> regs_coef_wr_bank != regs_bank_next)
  else $error("coefficient write into the active bank");

  // A swap is settled before the block reports idle
  assert property (idle |-> !swap_pending)
  else $error("idle with a swap still pending");

  // Coincidence configuration: changed only while idle, and never out of range
  a_coin_config_while_idle :
  assert property (!$stable({regs_coin_mode, regs_coin_veto, regs_coin_time, regs_coin_trial,
                             regs_coin_beams}) |-> $past(idle))
  else $error("coincidence configuration changed while not idle");

  a_coin_config_in_range :
  assert property (regs_coin_mode != 2'd3 && regs_coin_beams != '0 &&
                   regs_coin_beams <= MFB_COIN_BEAMS_W'(MFB_BEAMS - 1))
  else $error("coincidence mode %0d or beams %0d out of range", regs_coin_mode, regs_coin_beams);

  // At most one write and one read are in flight, and each gets exactly one response
  int writes_open;
  int data_open;
  int reads_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open <= 0;
      data_open <= 0;
      reads_open <= 0;
    end else if (reset_seen) begin
      writes_open <= writes_open + (s_axil_awvalid && s_axil_awready) -
          (s_axil_bvalid && s_axil_bready);
      data_open <= data_open + (s_axil_wvalid && s_axil_wready) - (s_axil_bvalid && s_axil_bready);
      reads_open <= reads_open + (s_axil_arvalid && s_axil_arready) -
          (s_axil_rvalid && s_axil_rready);
      assert (writes_open >= 0 && writes_open <= 1 && data_open >= 0 && data_open <= 1)
      else $error("write channels out of step: %0d addresses, %0d data", writes_open, data_open);
      assert (reads_open >= 0 && reads_open <= 1)
      else $error("read responses out of step: %0d open", reads_open);
    end
  end

  // Nothing is offered or taken while in reset. The check samples on the falling edge once
  // the reset has been low at a rising edge, so that it has reached every flop.
  logic reset_held;
  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  always @(negedge clk) begin
    if (!rst_n && reset_held) begin
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
              !s_axil_rvalid)
      else $error("register port handshakes during reset");
    end
  end

endmodule

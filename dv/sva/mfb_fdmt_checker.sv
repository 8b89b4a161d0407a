// FDMT front end port checks: the reset rule, the always-ready input, handshakes and memory bursts
module mfb_fdmt_checker #(
    parameter AXI_ID_W = 4
) (
    clk,
    rst_n,
    s_axis_spec_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tvalid,
    m_axis_tlast,
    m_axis_tready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rvalid,
    m_axi_rlast,
    m_axi_rready,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid
);

  `include "mfb_fdmt_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_axis_spec_tready;
  input logic [63:0] m_axis_tdata;
  input logic [15:0] m_axis_tuser;
  input logic m_axis_tvalid;
  input logic m_axis_tlast;
  input logic m_axis_tready;
  input logic [AXI_ID_W-1:0] m_axi_awid;
  input logic [63:0] m_axi_awaddr;
  input logic [7:0] m_axi_awlen;
  input logic [2:0] m_axi_awsize;
  input logic [1:0] m_axi_awburst;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [127:0] m_axi_wdata;
  input logic [15:0] m_axi_wstrb;
  input logic m_axi_wlast;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [AXI_ID_W-1:0] m_axi_arid;
  input logic [63:0] m_axi_araddr;
  input logic [7:0] m_axi_arlen;
  input logic [2:0] m_axi_arsize;
  input logic [1:0] m_axi_arburst;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic m_axi_rvalid;
  input logic m_axi_rlast;
  input logic m_axi_rready;
  input logic s_axil_awready;
  input logic s_axil_wready;
  input logic s_axil_bvalid;
  input logic s_axil_arready;
  input logic s_axil_rvalid;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Rising edges since the reset was released, up to three
  logic [1:0] edges_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges_out <= 2'd0;
    else if (edges_out != 2'd3) edges_out <= edges_out + 2'd1;
  end

  wire any_handshake_out = s_axis_spec_tready || m_axis_tvalid || m_axi_awvalid || m_axi_wvalid ||
      m_axi_bready || m_axi_arvalid || m_axi_rready || s_axil_awready || s_axil_wready ||
      s_axil_bvalid || s_axil_arready || s_axil_rvalid;

  // The first two edges after the reset see every ready and valid low, and the input is ready
  // from the third on
  assert property (edges_out < 2'd2 |-> !any_handshake_out)
  else $error("ready or valid high in the first two clocks after reset");

  assert property (edges_out >= 2'd2 |-> s_axis_spec_tready)
  else $error("spectrum input not ready after the first two clocks after reset");

  // Outputs hold until taken
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ))
  else $error("output beat changed before the bank took it");

  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else $error("write address changed before it was taken");

  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("write data changed before it was taken");

  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else $error("read address changed before it was taken");

  // Writes are single 16-byte beats with ID zero
  assert property (m_axi_awvalid |-> m_axi_awid == '0 && m_axi_awlen == 8'd0 &&
                   m_axi_awsize == FDMT_AXI_SIZE_16 && m_axi_awburst == FDMT_AXI_BURST_INCR &&
                   m_axi_awaddr[3:0] == 4'd0)
  else $error("write burst 0x%016x length %0d is not a single aligned beat", m_axi_awaddr, m_axi_awlen);

  assert property (m_axi_wvalid |-> m_axi_wlast && m_axi_wstrb != '0)
  else $error("write beat without wlast or with no strobe");

  // Reads are INCR bursts of 1 to 16 beats with ID zero that never cross 4 KB
  assert property (m_axi_arvalid |-> m_axi_arid == '0 && m_axi_arlen < FDMT_AXI_MAX_BURST &&
                   m_axi_arsize == FDMT_AXI_SIZE_16 && m_axi_arburst == FDMT_AXI_BURST_INCR &&
                   m_axi_araddr[3:0] == 4'd0)
  else $error("read burst 0x%016x length %0d out of rule", m_axi_araddr, m_axi_arlen);

  assert property (m_axi_arvalid |->
                   {1'b0, m_axi_araddr[11:0]} + 13'(({5'd0, m_axi_arlen} + 13'd1) << 4) <= 13'h1000)
  else $error("read burst 0x%016x of %0d beats crosses 4 KB", m_axi_araddr, m_axi_arlen + 1);

  // Corner cases reached
  cover property (m_axis_tvalid && !m_axis_tready);
  cover property (m_axi_awvalid && m_axi_arvalid);
  cover property (m_axi_arvalid && m_axi_arready && m_axi_arlen == 8'd15);
  cover property (m_axi_wvalid && m_axi_wready && m_axi_wstrb != '1);

  // Nothing is offered or taken while in reset. The check samples on the falling edge once
  // the reset has been low at a rising edge, so that it has reached every flop.
  logic reset_held;
  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  always @(negedge clk) begin
    if (!rst_n && reset_held) begin
      assert (!any_handshake_out)
      else $error("FDMT port active during reset");
    end
  end

endmodule

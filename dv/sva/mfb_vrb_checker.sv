// Ring-buffer controller port checks: reset release, stream and AXI handshakes, burst shape
module mfb_vrb_checker #(
    parameter AXI_ID_W = 4
) (
    clk,
    rst_n,
    s_axis_volt_tready,
    s_axis_trig_tready,
    m_axis_dump_tdata,
    m_axis_dump_tuser,
    m_axis_dump_tlast,
    m_axis_dump_tvalid,
    m_axis_dump_tready,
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
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rready,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq
);

  `include "mfb_vrb_defs.vh"

  localparam BEAT_BYTES = VRB_AXI_DATA_W / 8;
  localparam PAGE_BYTES = 4096;

  input logic clk;
  input logic rst_n;
  input logic s_axis_volt_tready;
  input logic s_axis_trig_tready;
  input logic [VRB_AXI_DATA_W-1:0] m_axis_dump_tdata;
  input logic [1:0] m_axis_dump_tuser;
  input logic m_axis_dump_tlast;
  input logic m_axis_dump_tvalid;
  input logic m_axis_dump_tready;
  input logic [AXI_ID_W-1:0] m_axi_awid;
  input logic [VRB_AXI_ADDR_W-1:0] m_axi_awaddr;
  input logic [7:0] m_axi_awlen;
  input logic [2:0] m_axi_awsize;
  input logic [1:0] m_axi_awburst;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [VRB_AXI_DATA_W-1:0] m_axi_wdata;
  input logic [BEAT_BYTES-1:0] m_axi_wstrb;
  input logic m_axi_wlast;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic m_axi_bready;
  input logic [AXI_ID_W-1:0] m_axi_arid;
  input logic [VRB_AXI_ADDR_W-1:0] m_axi_araddr;
  input logic [7:0] m_axi_arlen;
  input logic [2:0] m_axi_arsize;
  input logic [1:0] m_axi_arburst;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic m_axi_rready;
  input logic s_axil_awready;
  input logic s_axil_wready;
  input logic s_axil_bvalid;
  input logic s_axil_arready;
  input logic s_axil_rvalid;
  input logic irq;

  // The inputs may toggle at random before the first reset, so nothing is checked until
  // one has been seen.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Rising edges since the reset was released, up to four
  logic [2:0] edges_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_out <= 3'd0;
    end else if (edges_out != 3'd4) begin
      edges_out <= edges_out + 3'd1;
    end
  end

  wire [11:0] handshakes = {
    s_axis_volt_tready,
    s_axis_trig_tready,
    m_axis_dump_tvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    s_axil_bvalid || s_axil_rvalid
  };

  // Nothing is offered or taken at the first two edges after reset
  assert property (edges_out < 3'd2 |-> handshakes == '0)
  else $error("port handshake at an edge right after reset: %b", handshakes);

  // Live voltages and memory responses never wait from the fifth edge on
  assert property (edges_out == 3'd4 |-> s_axis_volt_tready && m_axi_bready && m_axi_rready)
  else $error("voltage stream or memory response held back out of reset");

  // Offers hold until taken
  assert property (m_axis_dump_tvalid && !m_axis_dump_tready |=> m_axis_dump_tvalid &&
                   $stable(m_axis_dump_tdata) && $stable(m_axis_dump_tuser) && $stable(m_axis_dump_tlast))
  else $error("dump beat changed before it was taken");

  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr) &&
                   $stable(m_axi_awlen))
  else $error("write address changed before it was taken");

  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) &&
                   $stable(m_axi_wlast))
  else $error("write data changed before it was taken");

  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_araddr) &&
                   $stable(m_axi_arlen))
  else $error("read address changed before it was taken");

  // Burst shape: one ID of zero, 16-byte INCR beats, all strobes, inside one 4 KB page
  assert property (m_axi_awvalid |-> m_axi_awid == '0 && m_axi_awsize == VRB_AXI_SIZE_16 &&
                   m_axi_awburst == VRB_AXI_BURST_INCR &&
                   {1'b0, m_axi_awaddr[11:0]} + 13'((32'(m_axi_awlen) + 1) * BEAT_BYTES) <= 13'(PAGE_BYTES))
  else $error("write burst at 0x%016x of %0d beats out of shape", m_axi_awaddr, m_axi_awlen + 1);

  assert property (m_axi_arvalid |-> m_axi_arid == '0 && m_axi_arsize == VRB_AXI_SIZE_16 &&
                   m_axi_arburst == VRB_AXI_BURST_INCR &&
                   {1'b0, m_axi_araddr[11:0]} + 13'((32'(m_axi_arlen) + 1) * BEAT_BYTES) <= 13'(PAGE_BYTES))
  else $error("read burst at 0x%016x of %0d beats out of shape", m_axi_araddr, m_axi_arlen + 1);

  assert property (m_axi_awvalid |-> m_axi_awaddr[3:0] == 4'd0)
  else $error("write address 0x%016x not on a beat", m_axi_awaddr);

  assert property (m_axi_arvalid |-> m_axi_araddr[3:0] == 4'd0)
  else $error("read address 0x%016x not on a beat", m_axi_araddr);

  assert property (m_axi_wvalid |-> m_axi_wstrb == '1)
  else $error("write beat without every strobe");

  // The interrupt is low in reset
  always @(negedge clk) begin
    if (reset_seen && !rst_n) begin
      assert (!irq)
      else $error("irq high in reset");
    end
  end

endmodule

// Cover points of the ring-buffer controller's test plan, seen at its ports
module mfb_vrb_plan_cover (
    clk,
    rst_n,
    s_axis_volt_tdata,
    s_axis_volt_tuser,
    s_axis_volt_tvalid,
    s_axis_volt_tready,
    s_axis_trig_tvalid,
    s_axis_trig_tready,
    m_axis_dump_tdata,
    m_axis_dump_tuser,
    m_axis_dump_tvalid,
    m_axis_dump_tready,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    irq
);

  `include "mfb_vrb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [127:0] s_axis_volt_tdata;
  input logic s_axis_volt_tuser;
  input logic s_axis_volt_tvalid;
  input logic s_axis_volt_tready;
  input logic s_axis_trig_tvalid;
  input logic s_axis_trig_tready;
  input logic [127:0] m_axis_dump_tdata;
  input logic [1:0] m_axis_dump_tuser;
  input logic m_axis_dump_tvalid;
  input logic m_axis_dump_tready;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [1:0] m_axi_bresp;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic [1:0] m_axi_rresp;
  input logic m_axi_rlast;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic [VRB_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic irq;

  default clocking cb @(posedge clk);
  endclocking

  // Packet states and dumps
  wire dump_take = m_axis_dump_tvalid && m_axis_dump_tready;
  wire packet_take = dump_take && m_axis_dump_tuser == VRB_KIND_PACKET;
  wire [VRB_STATE_W-1:0] packet_state = m_axis_dump_tdata[VRB_DP_STATE_LSB+:VRB_STATE_W];

  c_packet_valid :
  cover property (disable iff (!rst_n) packet_take && packet_state == VRB_STATE_VALID);
  c_packet_expired :
  cover property (disable iff (!rst_n) packet_take && packet_state == VRB_STATE_EXPIRED);
  c_packet_missing :
  cover property (disable iff (!rst_n) packet_take && packet_state == VRB_STATE_MISSING);
  c_packet_unwritten :
  cover property (disable iff (!rst_n) packet_take && packet_state == VRB_STATE_UNWRITTEN);
  c_packet_read_error :
  cover property (disable iff (!rst_n) packet_take && packet_state == VRB_STATE_READ_ERROR);
  c_dump_cut :
  cover property (disable iff (!rst_n)
      dump_take && m_axis_dump_tuser == VRB_KIND_TRAILER && m_axis_dump_tdata[VRB_DT_CUT_BIT]);
  c_dump_held :
  cover property (disable iff (!rst_n)
      m_axis_dump_tvalid && !m_axis_dump_tready && m_axis_dump_tuser == VRB_KIND_PACKET);
  c_trigger_held :
  cover property (disable iff (!rst_n) s_axis_trig_tvalid && !s_axis_trig_tready);
  c_restart_header :
  cover property (disable iff (!rst_n)
      s_axis_volt_tvalid && s_axis_volt_tready && s_axis_volt_tuser
      && s_axis_volt_tdata[VRB_PH_RESTART_BIT]);

  // Error responses on the memory
  c_write_error :
  cover property (disable iff (!rst_n) m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00);
  c_read_error :
  cover property (disable iff (!rst_n) m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00);
  c_irq_raised :
  cover property (disable iff (!rst_n) !irq ##1 irq);

  // Register writes refused, by the rule of their address
  typedef enum logic [2:0] {
    CLASS_UNMAPPED,
    CLASS_READ_ONLY,
    CLASS_CTRL,
    CLASS_DRAINED,
    CLASS_IDLE,
    CLASS_RANGE,
    CLASS_FREE
  } write_class_t;

  function automatic write_class_t class_of(input logic [VRB_AXIL_ADDR_W-1:0] address);
    logic [11:0] word;
    word = {address[11:2], 2'b00};
    if (word <= VRB_REG_SIZE1 || word == VRB_REG_STATUS) return CLASS_READ_ONLY;
    if (word >= VRB_REG_COUNTERS && word < VRB_REG_COUNTERS + 4 * VRB_COUNTERS)
      return CLASS_READ_ONLY;
    if (word == VRB_REG_CTRL) return CLASS_CTRL;
    if (word == VRB_REG_F || word == VRB_REG_DELAY_INDEX) return CLASS_RANGE;
    if (word >= VRB_REG_EPOCH && word <= VRB_REG_TAG_BASE_HI) return CLASS_DRAINED;
    if (word >= VRB_REG_RATIO && word <= VRB_REG_DELAY_DATA) return CLASS_IDLE;
    if (word == VRB_REG_IRQ_ENABLE || word == VRB_REG_IRQ_STATUS) return CLASS_FREE;
    return CLASS_UNMAPPED;
  endfunction

  // The address is taken when it is accepted, and a write has one response, so a queue of one
  // is enough while the slave takes one write at a time. A deeper slave is still judged by the
  // address of its latest write.
  write_class_t write_class;

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) write_class <= class_of(s_axil_awaddr);
  end

  wire refused = s_axil_bvalid && s_axil_bready && s_axil_bresp == VRB_AXI_RESP_SLVERR;

  c_slverr_unmapped :
  cover property (disable iff (!rst_n) refused && write_class == CLASS_UNMAPPED);
  c_slverr_read_only :
  cover property (disable iff (!rst_n) refused && write_class == CLASS_READ_ONLY);
  c_slverr_enable :
  cover property (disable iff (!rst_n) refused && write_class == CLASS_CTRL);
  c_slverr_not_drained :
  cover property (disable iff (!rst_n) refused && write_class == CLASS_DRAINED);
  c_slverr_not_idle :
  cover property (disable iff (!rst_n) refused && write_class == CLASS_IDLE);
  c_slverr_range :
  cover property (disable iff (!rst_n) refused && write_class == CLASS_RANGE);

  // Bursts outstanding when reset falls
  logic write_open;
  logic read_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open <= 1'b0;
      read_open  <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) write_open <= 1'b1;
      else if (m_axi_bvalid && m_axi_bready) write_open <= 1'b0;
      if (m_axi_arvalid && m_axi_arready) read_open <= 1'b1;
      else if (m_axi_rvalid && m_axi_rready && m_axi_rlast) read_open <= 1'b0;
    end
  end

  c_reset_with_bursts_open :
  cover property (!rst_n && write_open && read_open);

endmodule

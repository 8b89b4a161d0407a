// FDMT register checks: AXI4-Lite handshakes, refusal rules, plan and mask ports, counters
module mfb_fdmt_regs_checker (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq,
    regs_enable,
    regs_active_beams,
    regs_active_trials,
    regs_out_offset,
    regs_out_shift,
    regs_fill,
    regs_base,
    regs_plan_we,
    regs_mask_we,
    regs_mask_re,
    regs_mask_swap,
    in_swap_pending,
    idle,
    plan_fits,
    irq_status,
    irq_enable,
    irq_set,
    counter_clear,
    count_step
);

  `include "mfb_fdmt_defs.vh"

  localparam STEP_W = 5;

  input logic clk;
  input logic rst_n;
  input logic [FDMT_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic [FDMT_AXIL_DATA_W-1:0] s_axil_wdata;
  input logic [3:0] s_axil_wstrb;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic [FDMT_AXIL_ADDR_W-1:0] s_axil_araddr;
  input logic s_axil_arvalid;
  input logic s_axil_arready;
  input logic [FDMT_AXIL_DATA_W-1:0] s_axil_rdata;
  input logic [1:0] s_axil_rresp;
  input logic s_axil_rvalid;
  input logic s_axil_rready;
  input logic irq;
  input logic regs_enable;
  input logic [FDMT_ACTIVE_BEAMS_W-1:0] regs_active_beams;
  input logic [FDMT_ACTIVE_TRIALS_W-1:0] regs_active_trials;
  input logic [FDMT_OFFSET_W-1:0] regs_out_offset;
  input logic [FDMT_SHIFT_W-1:0] regs_out_shift;
  input logic [FDMT_VALUE_W-1:0] regs_fill;
  input logic [FDMT_AXI_ADDR_W-1:0] regs_base;
  input logic regs_plan_we;
  input logic regs_mask_we;
  input logic regs_mask_re;
  input logic regs_mask_swap;
  input logic in_swap_pending;
  input logic idle;
  input logic plan_fits;
  input logic [FDMT_IRQ_W-1:0] irq_status;
  input logic [FDMT_IRQ_W-1:0] irq_enable;
  input logic [FDMT_IRQ_W-1:0] irq_set;
  input logic counter_clear;
  input logic [FDMT_COUNTERS*STEP_W-1:0] count_step;

  // The inputs may toggle at random before the first reset, so nothing is checked until
  // one has been seen.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Address classes of the register map
  localparam [2:0] CLASS_NONE = 3'd0;
  localparam [2:0] CLASS_READ_ONLY = 3'd1;
  localparam [2:0] CLASS_ALWAYS = 3'd2;
  localparam [2:0] CLASS_IDLE = 3'd3;
  localparam [2:0] CLASS_CTRL = 3'd4;
  localparam [2:0] CLASS_MASK = 3'd5;

  function automatic logic [2:0] address_class(input logic [FDMT_AXIL_ADDR_W-1:0] address);
    logic [FDMT_AXIL_ADDR_W-1:0] word_address;
    word_address = {address[FDMT_AXIL_ADDR_W-1:2], 2'b00};
    case (word_address)
      FDMT_REG_ID, FDMT_REG_SIZE0, FDMT_REG_SIZE1, FDMT_REG_SIZE2, FDMT_REG_STATUS:
      return CLASS_READ_ONLY;
      FDMT_REG_CTRL: return CLASS_CTRL;
      FDMT_REG_ACTIVE, FDMT_REG_OUT_OFFSET, FDMT_REG_OUT_SHIFT, FDMT_REG_FILL, FDMT_REG_BASE_LO,
      FDMT_REG_BASE_HI, FDMT_REG_PLAN_INDEX, FDMT_REG_PLAN_DATA, FDMT_REG_PLAN_WINDOW:
      return CLASS_IDLE;
      FDMT_REG_IRQ_ENABLE, FDMT_REG_IRQ_STATUS: return CLASS_ALWAYS;
      default: begin
        if (word_address >= FDMT_REG_PLAN_ROWS && word_address <= FDMT_REG_PLAN_ROWS + 4 * FDMT_LEVELS) begin
          return CLASS_IDLE;
        end
        if (word_address >= FDMT_REG_COUNTERS && word_address < FDMT_REG_COUNTERS + 4 * FDMT_COUNTERS) begin
          return CLASS_READ_ONLY;
        end
        if (word_address >= FDMT_REG_MASK && word_address < FDMT_REG_MASK + 4 * FDMT_MASK_WORDS) begin
          return CLASS_MASK;
        end
        return CLASS_NONE;
      end
    endcase
  endfunction

  // Write and read requests as seen on the bus
  logic [FDMT_AXIL_ADDR_W-1:0] write_address;
  logic [FDMT_AXIL_DATA_W-1:0] write_data;
  logic [3:0] write_strb;
  logic [FDMT_AXIL_ADDR_W-1:0] read_address;
  logic aw_seen;
  logic w_seen;
  int writes_open;
  int data_open;
  int reads_open;

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire [FDMT_AXIL_ADDR_W-1:0] accept_address = aw_take ? s_axil_awaddr : write_address;
  wire [FDMT_AXIL_DATA_W-1:0] accept_data = w_take ? s_axil_wdata : write_data;
  wire [3:0] accept_strb = w_take ? s_axil_wstrb : write_strb;
  wire write_accepted = (aw_take || aw_seen) && (w_take || w_seen);
  wire [2:0] accept_class = address_class(accept_address);
  wire accept_enables = write_accepted && accept_class == CLASS_CTRL && accept_strb[0] &&
      accept_data[FDMT_CTRL_ENABLE] && !regs_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_seen <= 1'b0;
      w_seen <= 1'b0;
      writes_open <= 0;
      data_open <= 0;
      reads_open <= 0;
    end else if (reset_seen) begin
      if (aw_take) write_address <= s_axil_awaddr;
      if (w_take) begin
        write_data <= s_axil_wdata;
        write_strb <= s_axil_wstrb;
      end
      aw_seen <= (aw_seen || aw_take) && !write_accepted;
      w_seen <= (w_seen || w_take) && !write_accepted;
      if (s_axil_arvalid && s_axil_arready) read_address <= s_axil_araddr;

      writes_open <= writes_open + (aw_take ? 1 : 0) - (s_axil_bvalid && s_axil_bready ? 1 : 0);
      data_open <= data_open + (w_take ? 1 : 0) - (s_axil_bvalid && s_axil_bready ? 1 : 0);
      reads_open <= reads_open + (s_axil_arvalid && s_axil_arready ? 1 : 0) -
          (s_axil_rvalid && s_axil_rready ? 1 : 0);
      assert (writes_open >= 0 && writes_open <= 1 && data_open >= 0 && data_open <= 1)
      else $error("write channels out of step: %0d addresses, %0d data", writes_open, data_open);
      assert (reads_open >= 0 && reads_open <= 1)
      else $error("read responses out of step: %0d open", reads_open);
    end
  end

  // Responses hold until taken
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("write response changed before it was taken");

  assert property (s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp))
  else $error("read response changed before it was taken");

  assert property (write_accepted |=> s_axil_bvalid)
  else $error("no write response at the accepting edge");

  // Refusal rules, against the state before the accepting edge
  assert property (write_accepted && (accept_class == CLASS_NONE || accept_class == CLASS_READ_ONLY)
                   |=> s_axil_bresp == FDMT_AXI_RESP_SLVERR)
  else $error("write to 0x%03x accepted though it is unmapped or read-only", $past(accept_address));

  assert property (write_accepted && accept_class == CLASS_IDLE && !idle
                   |=> s_axil_bresp == FDMT_AXI_RESP_SLVERR)
  else $error("write to 0x%03x accepted while not idle", $past(accept_address));

  assert property (write_accepted && accept_class == CLASS_MASK |=>
                   s_axil_bresp == ($past(in_swap_pending) ? FDMT_AXI_RESP_SLVERR : FDMT_AXI_RESP_OKAY))
  else $error("mask write answered against the pending swap");

  assert property (accept_enables && (!plan_fits || !idle) |=> s_axil_bresp == FDMT_AXI_RESP_SLVERR &&
                   !regs_enable)
  else $error("enable set with a plan that does not fit or while not idle");

  assert property (accept_enables && !plan_fits |=> irq_status[FDMT_IRQ_PLAN])
  else $error("refused plan not reported");

  assert property (write_accepted && accept_class == CLASS_ALWAYS |=> s_axil_bresp == FDMT_AXI_RESP_OKAY)
  else $error("interrupt register write refused");

  // A read answers two or three clocks after its address, the mask window taking the longer
  assert property (s_axil_arvalid && s_axil_arready |-> ##[2:3] s_axil_rvalid)
  else $error("read of 0x%03x not answered", read_address);

  assert property (s_axil_arvalid && s_axil_arready && address_class(s_axil_araddr) == CLASS_NONE
                   |-> ##2 s_axil_rvalid && s_axil_rresp == FDMT_AXI_RESP_SLVERR && s_axil_rdata == '0)
  else $error("read of unmapped 0x%03x answered", read_address);

  // Configuration changes only where its rule allows it
  assert property (!$stable(regs_active_beams) || !$stable(regs_active_trials) ||
                   !$stable(regs_out_offset) || !$stable(regs_out_shift) || !$stable(regs_fill) ||
                   !$stable(regs_base) |-> $past(idle))
  else $error("configuration changed while not idle");

  assert property (regs_active_beams >= 1 && regs_active_beams <= FDMT_BEAMS &&
                   regs_active_trials >= 1 && regs_active_trials <= FDMT_TRIALS)
  else $error("active sizes out of range: %0d beams, %0d trials", regs_active_beams, regs_active_trials);

  assert property (regs_base[11:0] == '0)
  else $error("store base not aligned to 4 KB");

  assert property ($rose(regs_enable) |-> $past(idle && plan_fits))
  else $error("enabled while not idle or with a plan that does not fit");

  // Plan and mask ports
  assert property (regs_plan_we |-> $past(idle))
  else $error("plan written while not idle");

  assert property (regs_mask_we |-> !$past(in_swap_pending))
  else $error("mask written while a swap was pending");

  assert property (regs_mask_swap |-> !$past(in_swap_pending))
  else $error("swap requested while one was pending");

  // No write can be accepted in the clock between a swap request and its pending bit
  assert property (regs_mask_swap |-> !write_accepted)
  else $error("write accepted before the requested swap shows as pending");

  assert property (regs_mask_re |-> !$past(regs_mask_re))
  else $error("mask read twice for one address");

  // Interrupts: an event always leaves its bit set, even against a clearing write, and a bit
  // rises only by its events
  assert property (irq == |(irq_status & irq_enable))
  else $error("irq does not follow the enabled status");

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < FDMT_IRQ_W; bit_index = bit_index + 1) begin : g_irq
      assert property (irq_set[bit_index] |=> irq_status[bit_index])
      else $error("interrupt event %0d lost", bit_index);

      assert property (!irq_status[bit_index] ##1 irq_status[bit_index] |-> $past(irq_set[bit_index]))
      else $error("interrupt bit %0d set with no event", bit_index);
    end
  endgenerate

  // Every counter event reached
  genvar count_index;
  generate
    for (count_index = 0; count_index < FDMT_COUNTERS; count_index = count_index + 1) begin : g_count
      cover property (count_step[count_index*STEP_W+:STEP_W] != '0);
    end
  endgenerate

  // Corner cases reached
  cover property (accept_enables && !plan_fits);
  cover property (write_accepted && accept_class == CLASS_MASK && in_swap_pending);
  cover property (regs_mask_swap && idle);
  cover property (counter_clear);

  // Nothing is offered or taken while in reset. The check samples on the falling edge once
  // the reset has been low at a rising edge, so that it has reached every flop.
  logic reset_held;
  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  always @(negedge clk) begin
    if (!rst_n && reset_held) begin
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
              !s_axil_rvalid && !irq && !regs_plan_we && !regs_mask_we && !regs_mask_re &&
              !regs_mask_swap && !regs_enable)
      else $error("register port active during reset");
    end
  end

endmodule

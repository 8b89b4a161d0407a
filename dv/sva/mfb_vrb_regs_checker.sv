// Ring-buffer controller register checks: AXI4-Lite handshakes, refusal rules, delay port and counters
module mfb_vrb_regs_checker (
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
    regs_start,
    regs_epoch,
    regs_f,
    regs_data_base,
    regs_tag_base,
    regs_ratio,
    regs_offset,
    regs_pre,
    regs_post,
    regs_wait_limit,
    regs_delay_we,
    regs_delay_re,
    idle,
    drained,
    irq_status,
    irq_enable,
    in_cnt_framing,
    in_cnt_room,
    in_cnt_late,
    in_cnt_gap,
    in_cnt_idle,
    wr_cnt_pkt,
    wr_cnt_err,
    trig_cnt_queued,
    trig_cnt_drop,
    rd_cnt_rd_err,
    dump_cnt_dump,
    dump_cnt_cut,
    dump_cnt_state_valid,
    dump_cnt_state,
    counter_clear,
    counter_words
);

  `include "mfb_vrb_defs.vh"

  localparam COUNTER_W = 32;
  localparam SLOTS = 32;

  input logic clk;
  input logic rst_n;
  input logic [VRB_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic [VRB_AXIL_DATA_W-1:0] s_axil_wdata;
  input logic [3:0] s_axil_wstrb;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic [VRB_AXIL_ADDR_W-1:0] s_axil_araddr;
  input logic s_axil_arvalid;
  input logic s_axil_arready;
  input logic [VRB_AXIL_DATA_W-1:0] s_axil_rdata;
  input logic [1:0] s_axil_rresp;
  input logic s_axil_rvalid;
  input logic s_axil_rready;
  input logic irq;
  input logic regs_enable;
  input logic regs_start;
  input logic [VRB_EPOCH_W-1:0] regs_epoch;
  input logic [VRB_F_W-1:0] regs_f;
  input logic [VRB_AXI_ADDR_W-1:0] regs_data_base;
  input logic [VRB_AXI_ADDR_W-1:0] regs_tag_base;
  input logic [VRB_RATIO_W-1:0] regs_ratio;
  input logic [VRB_INDEX_W-1:0] regs_offset;
  input logic [VRB_PRE_W-1:0] regs_pre;
  input logic [VRB_PRE_W-1:0] regs_post;
  input logic [VRB_WAIT_W-1:0] regs_wait_limit;
  input logic regs_delay_we;
  input logic regs_delay_re;
  input logic idle;
  input logic drained;
  input logic [VRB_IRQ_W-1:0] irq_status;
  input logic [VRB_IRQ_W-1:0] irq_enable;
  input logic [1:0] in_cnt_framing;
  input logic in_cnt_room;
  input logic in_cnt_late;
  input logic in_cnt_gap;
  input logic in_cnt_idle;
  input logic wr_cnt_pkt;
  input logic wr_cnt_err;
  input logic trig_cnt_queued;
  input logic trig_cnt_drop;
  input logic rd_cnt_rd_err;
  input logic dump_cnt_dump;
  input logic dump_cnt_cut;
  input logic dump_cnt_state_valid;
  input logic [VRB_STATE_W-1:0] dump_cnt_state;
  input logic counter_clear;
  input logic [SLOTS*COUNTER_W-1:0] counter_words;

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
  localparam [2:0] CLASS_DRAINED = 3'd4;
  localparam [2:0] CLASS_CTRL = 3'd5;

  function automatic logic [2:0] address_class(input logic [VRB_AXIL_ADDR_W-1:0] address);
    logic [VRB_AXIL_ADDR_W-1:0] word_address;
    word_address = {address[VRB_AXIL_ADDR_W-1:2], 2'b00};
    case (word_address)
      VRB_REG_ID, VRB_REG_SIZE0, VRB_REG_SIZE1, VRB_REG_STATUS: return CLASS_READ_ONLY;
      VRB_REG_CTRL: return CLASS_CTRL;
      VRB_REG_EPOCH, VRB_REG_F, VRB_REG_DATA_BASE_LO, VRB_REG_DATA_BASE_HI, VRB_REG_TAG_BASE_LO,
      VRB_REG_TAG_BASE_HI:
      return CLASS_DRAINED;
      VRB_REG_RATIO, VRB_REG_OFFSET_LO, VRB_REG_OFFSET_HI, VRB_REG_PRE, VRB_REG_POST,
      VRB_REG_WAIT_LIMIT, VRB_REG_DELAY_INDEX, VRB_REG_DELAY_DATA:
      return CLASS_IDLE;
      VRB_REG_IRQ_ENABLE, VRB_REG_IRQ_STATUS: return CLASS_ALWAYS;
      default: begin
        if (word_address >= VRB_REG_COUNTERS && word_address < VRB_REG_COUNTERS + 4 * VRB_COUNTERS) begin
          return CLASS_READ_ONLY;
        end
        return CLASS_NONE;
      end
    endcase
  endfunction

  // Write and read requests as seen on the bus
  logic [VRB_AXIL_ADDR_W-1:0] write_address;
  logic [VRB_AXIL_DATA_W-1:0] write_data;
  logic [3:0] write_strb;
  logic [VRB_AXIL_ADDR_W-1:0] read_address;
  logic aw_seen;
  logic w_seen;
  int writes_open;
  int data_open;
  int reads_open;

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire [VRB_AXIL_ADDR_W-1:0] accept_address = aw_take ? s_axil_awaddr : write_address;
  wire [VRB_AXIL_DATA_W-1:0] accept_data = w_take ? s_axil_wdata : write_data;
  wire [3:0] accept_strb = w_take ? s_axil_wstrb : write_strb;
  wire write_accepted = (aw_take || aw_seen) && (w_take || w_seen);
  wire [2:0] accept_class = address_class(accept_address);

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

  // A write answers from the edge at which its later channel is accepted
  assert property (write_accepted |=> s_axil_bvalid)
  else $error("no write response at the accepting edge");

  // Refusal rules, against the state before the accepting edge
  assert property (write_accepted && (accept_class == CLASS_NONE || accept_class == CLASS_READ_ONLY)
                   |=> s_axil_bresp == VRB_AXI_RESP_SLVERR)
  else $error("write to 0x%03x accepted though it is unmapped or read-only", $past(accept_address));

  assert property (write_accepted && accept_class == CLASS_IDLE && !idle
                   |=> s_axil_bresp == VRB_AXI_RESP_SLVERR)
  else $error("write to 0x%03x accepted while not idle", $past(accept_address));

  assert property (write_accepted && accept_class == CLASS_DRAINED && !drained
                   |=> s_axil_bresp == VRB_AXI_RESP_SLVERR)
  else $error("write to 0x%03x accepted while not drained", $past(accept_address));

  assert property (write_accepted && accept_class == CLASS_CTRL && accept_strb[0] &&
                   accept_data[0] && !regs_enable && !drained
                   |=> s_axil_bresp == VRB_AXI_RESP_SLVERR)
  else $error("enable set while the block was not drained");

  assert property (write_accepted && accept_class == CLASS_ALWAYS |=> s_axil_bresp == VRB_AXI_RESP_OKAY)
  else $error("interrupt register write refused");

  // A read answers within three clocks, one of the delay table included
  assert property (s_axil_arvalid && s_axil_arready |-> ##[2:4] s_axil_rvalid)
  else $error("read of 0x%03x not answered", read_address);

  // Every read but one of the delay table answers in the clock after its address
  assert property (s_axil_arvalid && s_axil_arready && address_class(s_axil_araddr) == CLASS_NONE
                   |-> ##2 s_axil_rvalid &&
                   s_axil_rresp == VRB_AXI_RESP_SLVERR && s_axil_rdata == '0)
  else $error("read of unmapped 0x%03x answered", read_address);

  // Configuration changes only where its rule allows it
  assert property (!$stable(regs_ratio) || !$stable(regs_offset) || !$stable(regs_pre) ||
                   !$stable(regs_post) || !$stable(regs_wait_limit) |-> $past(idle))
  else $error("window register changed while a dump could use it");

  assert property (!$stable(regs_epoch) || !$stable(regs_f) || !$stable(regs_data_base) ||
                   !$stable(regs_tag_base) |-> $past(drained))
  else $error("ring register changed while not drained");

  assert property ($rose(regs_enable) |-> $past(drained))
  else $error("enabled while not drained");

  assert property (regs_start == $rose(regs_enable))
  else $error("start pulse out of step with the enable");

  assert property (regs_f >= VRB_F_MIN && regs_f <= VRB_F_MAX)
  else $error("F out of range: %0d", regs_f);

  assert property (regs_data_base[VRB_PACKET_SHIFT-1:0] == '0 && regs_tag_base[3:0] == '0)
  else $error("base not aligned");

  // Delay table port
  assert property (!(regs_delay_we && regs_delay_re))
  else $error("delay table read and write together");

  assert property (regs_delay_we |-> $past(idle))
  else $error("delay table written while not idle");

  assert property (regs_delay_re |-> $past(idle) || $past(idle, 2))
  else $error("delay table read while not idle");

  // Interrupts: an event always leaves its bit set, even against a clearing write, and a bit
  // rises only by its events
  assert property (irq == |(irq_status & irq_enable))
  else $error("irq does not follow the enabled status");

  wire [VRB_IRQ_W-1:0] irq_set;
  assign irq_set[VRB_IRQ_DUMP]  = dump_cnt_dump;
  assign irq_set[VRB_IRQ_DROP]  = in_cnt_room || trig_cnt_drop;
  assign irq_set[VRB_IRQ_ERROR] = wr_cnt_err || rd_cnt_rd_err;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < VRB_IRQ_W; bit_index = bit_index + 1) begin : g_irq
      assert property (irq_set[bit_index] |=> irq_status[bit_index])
      else $error("interrupt event %0d lost", bit_index);

      assert property (!irq_status[bit_index] ##1 irq_status[bit_index] |-> $past(irq_set[bit_index]))
      else $error("interrupt bit %0d set with no event", bit_index);
    end
  endgenerate

  // Every counter takes exactly its events, saturates and clears, the same property that the
  // counter proof checks. The last value, the events and the clear are held in flops of the
  // checker rather than taken by $past, which stopped the Verilator run on counts that the
  // simulator, given the same stimulus, read back as expected.
  `include "mfb_vrb_regs_steps.svh"

  logic clear_q;
  logic [SLOTS*COUNTER_W-1:0] counter_words_q;
  logic [2*VRB_COUNTERS-1:0] counter_steps_q;
  logic counters_armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_armed <= 1'b0;
    end else begin
      counters_armed <= reset_seen;
      clear_q <= counter_clear;
      counter_words_q <= counter_words;
      counter_steps_q <= counter_steps;
    end
  end

  genvar count_index;
  generate
    for (count_index = 0; count_index < VRB_COUNTERS; count_index = count_index + 1) begin : g_count
      wire [COUNTER_W-1:0] value = counter_words[count_index*COUNTER_W+:COUNTER_W];
      wire [COUNTER_W:0] sum = {1'b0, counter_words_q[count_index*COUNTER_W+:COUNTER_W]} +
          {{(COUNTER_W - 1) {1'b0}}, counter_steps_q[2*count_index+:2]};
      wire [COUNTER_W-1:0] expected = clear_q ? '0 : sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];

      assert property (counters_armed |-> value == expected)
      else $error("counter %0d is %0d, expected %0d", count_index, value, expected);
    end
  endgenerate

  // Nothing is offered or taken while in reset. The check samples on the falling edge once
  // the reset has been low at a rising edge, so that it has reached every flop.
  logic reset_held;
  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  always @(negedge clk) begin
    if (!rst_n && reset_held) begin
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
              !s_axil_rvalid && !irq && !regs_delay_we && !regs_delay_re)
      else $error("register port active during reset");
    end
  end

endmodule

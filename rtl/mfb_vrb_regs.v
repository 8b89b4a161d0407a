// Ring-buffer controller registers: AXI4-Lite slave, configuration, delay table port,
// counters and interrupt. A write is checked and committed at the clock edge at which the
// later of its two channels is accepted, and its response is offered from that edge, so a
// trigger accepted at the same edge always sees the written value. Reads answer a clock after
// their address, or two to three clocks after it for the delay table, whose read goes through
// the trigger unit's RAM.
module mfb_vrb_regs (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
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
    s_axil_arprot,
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
    regs_delay_addr,
    regs_delay_wdata,
    trig_delay_rdata,
    in_busy,
    wr_busy,
    trig_busy,
    rd_busy,
    rd_waiting,
    dump_busy,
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
    dump_cnt_state
);

  `include "mfb_vrb_defs.vh"

  localparam COUNTER_W = 32;
  localparam DATA_W = VRB_AXIL_DATA_W;
  localparam WORD_W = VRB_AXIL_ADDR_W - 2;

  // Register fields
  localparam CTRL_ENABLE_BIT = 0;
  localparam CTRL_CLEAR_BIT = 4;
  localparam STATUS_IDLE_BIT = 0;
  localparam STATUS_DRAINED_BIT = 1;
  localparam STATUS_DUMP_BIT = 2;
  localparam STATUS_ENABLED_BIT = 3;
  localparam STATUS_WAITING_BIT = 4;
  localparam DELAY_INDEX_W = 16;
  localparam [7:0] ID_VERSION = 8'd1;
  localparam [VRB_RATIO_W-1:0] RATIO_RESET = 24'h000100;
  localparam [VRB_WAIT_W-1:0] WAIT_LIMIT_RESET = 32'h00010000;
  localparam [VRB_F_W-1:0] F_MIN = VRB_F_MIN;
  localparam [VRB_F_W-1:0] F_MAX = VRB_F_MAX;
  localparam [DELAY_INDEX_W-1:0] INDEX_LIMIT = VRB_CHANNELS;
  localparam [VRB_CHANNEL_W-1:0] INDEX_STEP = 1;
  localparam SLOTS = 32;
  localparam SLOT_W = 5;
  localparam [WORD_W-1:0] WORD_LAST_SIZE = VRB_REG_SIZE1[11:2];
  localparam [WORD_W-1:0] WORD_FIRST_NAMED = VRB_REG_CTRL[11:2];
  localparam [WORD_W-1:0] WORD_LAST_NAMED = VRB_REG_IRQ_STATUS[11:2];
  localparam [WORD_W-1:0] WORD_FIRST_COUNTER = VRB_REG_COUNTERS[11:2];
  localparam [WORD_W-1:0] WORD_LAST_COUNTER = WORD_FIRST_COUNTER + VRB_COUNTERS - 1;

  // Build words
  localparam [7:0] SIZE_BEAMS = VRB_BEAMS;
  localparam [15:0] SIZE_CHANNELS = VRB_CHANNELS;
  localparam [7:0] SIZE_SAMPLES = VRB_SAMPLES;
  localparam [7:0] SIZE_TRIG = VRB_TRIG_DEPTH;
  localparam [7:0] SIZE_MAXP = VRB_MAX_PACKETS;
  localparam [7:0] SIZE_READ_AHEAD = VRB_RD_PACKETS;
  localparam [7:0] SIZE_BEATS = VRB_DATA_BEATS;
  localparam [7:0] SIZE_LARGE = VRB_BUILD_LARGE;

  input wire clk;
  input wire rst_n;

  // AXI4-Lite slave
  input wire [VRB_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [VRB_AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output reg [1:0] s_axil_bresp;
  output reg s_axil_bvalid;
  input wire s_axil_bready;
  input wire [VRB_AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output reg [VRB_AXIL_DATA_W-1:0] s_axil_rdata;
  output reg [1:0] s_axil_rresp;
  output reg s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;

  // Configuration
  output reg regs_enable;
  output reg regs_start;
  output reg [VRB_EPOCH_W-1:0] regs_epoch;
  output reg [VRB_F_W-1:0] regs_f;
  output wire [VRB_AXI_ADDR_W-1:0] regs_data_base;
  output wire [VRB_AXI_ADDR_W-1:0] regs_tag_base;
  output reg [VRB_RATIO_W-1:0] regs_ratio;
  output reg [VRB_INDEX_W-1:0] regs_offset;
  output reg [VRB_PRE_W-1:0] regs_pre;
  output reg [VRB_PRE_W-1:0] regs_post;
  output reg [VRB_WAIT_W-1:0] regs_wait_limit;

  // Delay table port
  output reg regs_delay_we;
  output reg regs_delay_re;
  output reg [VRB_CHANNEL_W-1:0] regs_delay_addr;
  output reg [VRB_DELAY_W-1:0] regs_delay_wdata;
  input wire [VRB_DELAY_W-1:0] trig_delay_rdata;

  // Status
  input wire in_busy;
  input wire wr_busy;
  input wire trig_busy;
  input wire rd_busy;
  input wire rd_waiting;
  input wire dump_busy;

  // Counter events
  input wire [1:0] in_cnt_framing;
  input wire in_cnt_room;
  input wire in_cnt_late;
  input wire in_cnt_gap;
  input wire in_cnt_idle;
  input wire wr_cnt_pkt;
  input wire wr_cnt_err;
  input wire trig_cnt_queued;
  input wire trig_cnt_drop;
  input wire rd_cnt_rd_err;
  input wire dump_cnt_dump;
  input wire dump_cnt_cut;
  input wire dump_cnt_state_valid;
  input wire [VRB_STATE_W-1:0] dump_cnt_state;

  reg [VRB_AXI_ADDR_W-1:VRB_PACKET_SHIFT] data_base;
  reg [VRB_AXI_ADDR_W-1:4] tag_base;
  reg [VRB_CHANNEL_W-1:0] delay_index;
  reg [VRB_IRQ_W-1:0] irq_enable;
  reg [VRB_IRQ_W-1:0] irq_status;

  assign regs_data_base = {data_base, {VRB_PACKET_SHIFT{1'b0}}};
  assign regs_tag_base  = {tag_base, 4'd0};

  // Block state
  wire idle = !trig_busy && !rd_busy && !dump_busy;
  wire drained = idle && !regs_enable && !in_busy && !wr_busy;

  // Ports open one clock after reset, so that nothing is taken in the reset clock
  reg  axil_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_live <= 1'b0;
    end else begin
      axil_live <= 1'b1;
    end
  end

  // Address map
  function is_mapped;
    input [WORD_W-1:0] word;
    begin
      is_mapped = (word <= WORD_LAST_SIZE) || (word >= WORD_FIRST_NAMED && word <= WORD_LAST_NAMED) ||
          (word >= WORD_FIRST_COUNTER && word <= WORD_LAST_COUNTER);
    end
  endfunction

  function [VRB_AXIL_ADDR_W-1:0] byte_address;
    input [WORD_W-1:0] word;
    begin
      byte_address = {word, 2'b00};
    end
  endfunction

  // Bit position of a register's word in the read vectors, from bits 6:2 of its address
  function integer slot;
    input [SLOT_W-1:0] number;
    begin
      slot = number * VRB_AXIL_DATA_W;
    end
  endfunction

  // Counters
  reg [COUNTER_W-1:0] counter[0:VRB_COUNTERS-1];
  wire [1:0] counter_step[0:VRB_COUNTERS-1];
  wire counter_clear;

  wire [SLOTS*COUNTER_W-1:0] counter_words;
  wire state_event = dump_cnt_state_valid;

  assign counter_step[VRB_CNT_PKT] = {1'b0, wr_cnt_pkt};
  assign counter_step[VRB_CNT_PKT_ROOM] = {1'b0, in_cnt_room};
  assign counter_step[VRB_CNT_PKT_LATE] = {1'b0, in_cnt_late};
  assign counter_step[VRB_CNT_PKT_GAP] = {1'b0, in_cnt_gap};
  assign counter_step[VRB_CNT_FRAMING] = in_cnt_framing;
  assign counter_step[VRB_CNT_PKT_IDLE] = {1'b0, in_cnt_idle};
  assign counter_step[VRB_CNT_TRIG] = {1'b0, trig_cnt_queued};
  assign counter_step[VRB_CNT_TRIG_DROP] = {1'b0, trig_cnt_drop};
  assign counter_step[VRB_CNT_DUMP] = {1'b0, dump_cnt_dump};
  assign counter_step[VRB_CNT_VALID] = {1'b0, state_event && dump_cnt_state == VRB_STATE_VALID};
  assign counter_step[VRB_CNT_EXPIRED] = {1'b0, state_event && dump_cnt_state == VRB_STATE_EXPIRED};
  assign counter_step[VRB_CNT_MISSING] = {1'b0, state_event && dump_cnt_state == VRB_STATE_MISSING};
  assign counter_step[VRB_CNT_UNWRITTEN] = {
    1'b0, state_event && dump_cnt_state == VRB_STATE_UNWRITTEN
  };
  assign counter_step[VRB_CNT_READ_ERROR] = {
    1'b0, state_event && dump_cnt_state == VRB_STATE_READ_ERROR
  };
  assign counter_step[VRB_CNT_WR_ERR] = {1'b0, wr_cnt_err};
  assign counter_step[VRB_CNT_RD_ERR] = {1'b0, rd_cnt_rd_err};
  assign counter_step[VRB_CNT_CUT] = {1'b0, dump_cnt_cut};

  genvar count_index;
  generate
    for (
        count_index = 0; count_index < VRB_COUNTERS; count_index = count_index + 1
    ) begin : g_counter
      wire [COUNTER_W:0] sum = {1'b0, counter[count_index]} +
          {{(COUNTER_W - 1) {1'b0}}, counter_step[count_index]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          counter[count_index] <= {COUNTER_W{1'b0}};
        end else if (counter_clear) begin
          counter[count_index] <= {COUNTER_W{1'b0}};
        end else if (sum[COUNTER_W]) begin
          counter[count_index] <= {COUNTER_W{1'b1}};
        end else begin
          counter[count_index] <= sum[COUNTER_W-1:0];
        end
      end

      assign counter_words[count_index*COUNTER_W+:COUNTER_W] = counter[count_index];
    end
  endgenerate

  assign counter_words[SLOTS*COUNTER_W-1:VRB_COUNTERS*COUNTER_W] = {
    ((SLOTS - VRB_COUNTERS) * COUNTER_W) {1'b0}
  };

  // Readable value of every named register, one word per slot
  reg [SLOTS*VRB_AXIL_DATA_W-1:0] named_words;

  always @* begin
    named_words = {(SLOTS * VRB_AXIL_DATA_W) {1'b0}};
    named_words[slot(VRB_REG_ID[SLOT_W+1:2])+:32] = {VRB_ID_MAGIC, SIZE_LARGE, ID_VERSION};
    named_words[slot(VRB_REG_SIZE0[SLOT_W+1:2])+:32] = {SIZE_SAMPLES, SIZE_CHANNELS, SIZE_BEAMS};
    named_words[slot(VRB_REG_SIZE1[SLOT_W+1:2])+:32] = {SIZE_BEATS, SIZE_READ_AHEAD, SIZE_MAXP,
                                                        SIZE_TRIG};
    named_words[slot(VRB_REG_CTRL[SLOT_W+1:2])+CTRL_ENABLE_BIT] = regs_enable;
    named_words[slot(VRB_REG_STATUS[SLOT_W+1:2])+STATUS_IDLE_BIT] = idle;
    named_words[slot(VRB_REG_STATUS[SLOT_W+1:2])+STATUS_DRAINED_BIT] = drained;
    named_words[slot(VRB_REG_STATUS[SLOT_W+1:2])+STATUS_DUMP_BIT] = rd_busy || dump_busy;
    named_words[slot(VRB_REG_STATUS[SLOT_W+1:2])+STATUS_ENABLED_BIT] = regs_enable;
    named_words[slot(VRB_REG_STATUS[SLOT_W+1:2])+STATUS_WAITING_BIT] = rd_waiting;
    named_words[slot(VRB_REG_EPOCH[SLOT_W+1:2])+:VRB_EPOCH_W] = regs_epoch;
    named_words[slot(VRB_REG_F[SLOT_W+1:2])+:VRB_F_W] = regs_f;
    named_words[slot(VRB_REG_DATA_BASE_LO[SLOT_W+1:2])+VRB_PACKET_SHIFT+:32-VRB_PACKET_SHIFT] =
        data_base[31:VRB_PACKET_SHIFT];
    named_words[slot(VRB_REG_DATA_BASE_HI[SLOT_W+1:2])+:32] = data_base[63:32];
    named_words[slot(VRB_REG_TAG_BASE_LO[SLOT_W+1:2])+4+:28] = tag_base[31:4];
    named_words[slot(VRB_REG_TAG_BASE_HI[SLOT_W+1:2])+:32] = tag_base[63:32];
    named_words[slot(VRB_REG_RATIO[SLOT_W+1:2])+:VRB_RATIO_W] = regs_ratio;
    named_words[slot(VRB_REG_OFFSET_LO[SLOT_W+1:2])+:32] = regs_offset[31:0];
    named_words[slot(VRB_REG_OFFSET_HI[SLOT_W+1:2])+:32] = regs_offset[63:32];
    named_words[slot(VRB_REG_PRE[SLOT_W+1:2])+:32] = regs_pre;
    named_words[slot(VRB_REG_POST[SLOT_W+1:2])+:32] = regs_post;
    named_words[slot(VRB_REG_WAIT_LIMIT[SLOT_W+1:2])+:32] = regs_wait_limit;
    named_words[slot(VRB_REG_DELAY_INDEX[SLOT_W+1:2])+:VRB_CHANNEL_W] = delay_index;
    named_words[slot(VRB_REG_IRQ_ENABLE[SLOT_W+1:2])+:VRB_IRQ_W] = irq_enable;
    named_words[slot(VRB_REG_IRQ_STATUS[SLOT_W+1:2])+:VRB_IRQ_W] = irq_status;
  end

  // Write channels
  // A channel is held until the other arrives. Neither is taken while a response waits, so a
  // write always completes at the edge of a handshake.
  reg aw_held;
  reg [WORD_W-1:0] aw_word_q;
  reg w_held;
  reg [VRB_AXIL_DATA_W-1:0] w_data_q;
  reg [3:0] w_strb_q;

  assign s_axil_awready = axil_live && !aw_held && !s_axil_bvalid;
  assign s_axil_wready  = axil_live && !w_held && !s_axil_bvalid;

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire wr_accept = (aw_held || aw_take) && (w_held || w_take);

  wire [WORD_W-1:0] wr_word = aw_held ? aw_word_q : s_axil_awaddr[VRB_AXIL_ADDR_W-1:2];
  wire [VRB_AXIL_DATA_W-1:0] wr_data = w_held ? w_data_q : s_axil_wdata;
  wire [3:0] wr_strb = w_held ? w_strb_q : s_axil_wstrb;
  wire [VRB_AXIL_ADDR_W-1:0] wr_address = byte_address(wr_word);

  wire [VRB_AXIL_DATA_W-1:0] wr_mask = {
    {8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}
  };

  // Each register merges the strobed bytes with its own value, which keeps the read multiplexer
  // off the path from the late AXI4-Lite address
  function [DATA_W-1:0] merge;
    input [DATA_W-1:0] old_word;
    input [DATA_W-1:0] new_word;
    input [DATA_W-1:0] mask;
    begin
      merge = (old_word & ~mask) | (new_word & mask);
    end
  endfunction

  // Bits outside a register's field are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W-1:0] epoch_value = merge(
      {{(DATA_W - VRB_EPOCH_W) {1'b0}}, regs_epoch}, wr_data, wr_mask
  );
  wire [DATA_W-1:0] f_value = merge({{(DATA_W - VRB_F_W) {1'b0}}, regs_f}, wr_data, wr_mask);
  wire [DATA_W-1:0] data_base_low_value = merge(
      {data_base[31:VRB_PACKET_SHIFT], {VRB_PACKET_SHIFT{1'b0}}}, wr_data, wr_mask
  );
  wire [DATA_W-1:0] data_base_high_value = merge(data_base[63:32], wr_data, wr_mask);
  wire [DATA_W-1:0] tag_base_low_value = merge({tag_base[31:4], 4'd0}, wr_data, wr_mask);
  wire [DATA_W-1:0] tag_base_high_value = merge(tag_base[63:32], wr_data, wr_mask);
  wire [DATA_W-1:0] ratio_value = merge(
      {{(DATA_W - VRB_RATIO_W) {1'b0}}, regs_ratio}, wr_data, wr_mask
  );
  wire [DATA_W-1:0] offset_low_value = merge(regs_offset[31:0], wr_data, wr_mask);
  wire [DATA_W-1:0] offset_high_value = merge(regs_offset[63:32], wr_data, wr_mask);
  wire [DATA_W-1:0] pre_value = merge(regs_pre, wr_data, wr_mask);
  wire [DATA_W-1:0] post_value = merge(regs_post, wr_data, wr_mask);
  wire [DATA_W-1:0] wait_limit_value = merge(regs_wait_limit, wr_data, wr_mask);
  wire [DATA_W-1:0] irq_enable_value = merge(
      {{(DATA_W - VRB_IRQ_W) {1'b0}}, irq_enable}, wr_data, wr_mask
  );
  wire [DATA_W-1:0] index_value = merge(
      {{(DATA_W - VRB_CHANNEL_W) {1'b0}}, delay_index}, wr_data, wr_mask
  );
  /* verilator lint_on UNUSEDSIGNAL */

  // Write rules, against the state before the accepting edge
  wire wr_sets_enable = wr_strb[0] && wr_data[CTRL_ENABLE_BIT];
  wire wr_f_ok = f_value[VRB_F_W-1:0] >= F_MIN && f_value[VRB_F_W-1:0] <= F_MAX;
  wire wr_index_ok = index_value[DELAY_INDEX_W-1:0] < INDEX_LIMIT;
  reg wr_allowed;

  always @* begin
    case (wr_address)
      VRB_REG_CTRL: wr_allowed = !(wr_sets_enable && !regs_enable && !drained);
      VRB_REG_EPOCH, VRB_REG_DATA_BASE_LO, VRB_REG_DATA_BASE_HI, VRB_REG_TAG_BASE_LO,
          VRB_REG_TAG_BASE_HI:
      wr_allowed = drained;
      VRB_REG_F: wr_allowed = drained && wr_f_ok;
      VRB_REG_RATIO, VRB_REG_OFFSET_LO, VRB_REG_OFFSET_HI, VRB_REG_PRE, VRB_REG_POST,
          VRB_REG_WAIT_LIMIT:
      wr_allowed = idle;
      VRB_REG_DELAY_INDEX: wr_allowed = idle && wr_index_ok;
      // The table has no byte mask, so a write must carry the whole word
      VRB_REG_DELAY_DATA: wr_allowed = idle && (wr_strb[2:0] == 3'b111);
      VRB_REG_IRQ_ENABLE, VRB_REG_IRQ_STATUS: wr_allowed = 1'b1;
      default: wr_allowed = 1'b0;
    endcase
  end

  // A refused write commits to the read-only ID word, which holds nothing
  wire wr_commit = wr_accept && wr_allowed;
  wire [VRB_AXIL_ADDR_W-1:0] commit_address = wr_commit ? wr_address : VRB_REG_ID;
  // The delay table's writes are decoded from the write itself rather than from commit_address,
  // because the address arrives late from the port.
  wire index_write = wr_accept && (wr_address == VRB_REG_DELAY_INDEX) && idle && wr_index_ok;
  wire table_write = wr_accept && (wr_address == VRB_REG_DELAY_DATA) && idle &&
      (wr_strb[2:0] == 3'b111);
  wire enable_rise = (commit_address == VRB_REG_CTRL) && wr_sets_enable && !regs_enable;
  wire [VRB_IRQ_W-1:0] irq_clear = (commit_address == VRB_REG_IRQ_STATUS) ?
      (wr_data[VRB_IRQ_W-1:0] & wr_mask[VRB_IRQ_W-1:0]) : {VRB_IRQ_W{1'b0}};

  // The clear is decoded from the write itself rather than from commit_address, because the
  // address arrives late from the port and the clear fans out to every counter bit.
  assign counter_clear = wr_accept && (wr_address == VRB_REG_CTRL) && wr_strb[0] &&
      wr_data[CTRL_CLEAR_BIT] && !(wr_sets_enable && !regs_enable && !drained);

  // Index after this edge, which a table read accepted at the same edge uses
  reg [VRB_CHANNEL_W-1:0] delay_index_next;

  always @* begin
    delay_index_next = delay_index;
    if (index_write) begin
      delay_index_next = index_value[VRB_CHANNEL_W-1:0];
    end else if (table_write) begin
      delay_index_next = delay_index + INDEX_STEP;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      aw_word_q <= {WORD_W{1'b0}};
      w_held <= 1'b0;
      w_data_q <= {VRB_AXIL_DATA_W{1'b0}};
      w_strb_q <= 4'd0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp <= VRB_AXI_RESP_OKAY;
    end else begin
      if (wr_accept) begin
        aw_held <= 1'b0;
        w_held <= 1'b0;
        s_axil_bvalid <= 1'b1;
        s_axil_bresp <= wr_allowed ? VRB_AXI_RESP_OKAY : VRB_AXI_RESP_SLVERR;
      end else begin
        if (aw_take) begin
          aw_held   <= 1'b1;
          aw_word_q <= s_axil_awaddr[VRB_AXIL_ADDR_W-1:2];
        end
        if (w_take) begin
          w_held   <= 1'b1;
          w_data_q <= s_axil_wdata;
          w_strb_q <= s_axil_wstrb;
        end
        if (s_axil_bvalid && s_axil_bready) begin
          s_axil_bvalid <= 1'b0;
        end
      end
    end
  end

  // Configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_enable <= 1'b0;
      regs_start <= 1'b0;
      regs_epoch <= {VRB_EPOCH_W{1'b0}};
      regs_f <= F_MIN;
      data_base <= {(VRB_AXI_ADDR_W - VRB_PACKET_SHIFT) {1'b0}};
      tag_base <= {(VRB_AXI_ADDR_W - 4) {1'b0}};
      regs_ratio <= RATIO_RESET;
      regs_offset <= {VRB_INDEX_W{1'b0}};
      regs_pre <= {VRB_PRE_W{1'b0}};
      regs_post <= {VRB_PRE_W{1'b0}};
      regs_wait_limit <= WAIT_LIMIT_RESET;
      delay_index <= {VRB_CHANNEL_W{1'b0}};
      irq_enable <= {VRB_IRQ_W{1'b0}};
    end else begin
      regs_start  <= enable_rise;
      delay_index <= delay_index_next;
      case (commit_address)
        VRB_REG_CTRL: begin
          if (wr_strb[0]) begin
            regs_enable <= wr_data[CTRL_ENABLE_BIT];
          end
        end
        VRB_REG_EPOCH: regs_epoch <= epoch_value[VRB_EPOCH_W-1:0];
        VRB_REG_F: regs_f <= f_value[VRB_F_W-1:0];
        VRB_REG_DATA_BASE_LO:
        data_base[31:VRB_PACKET_SHIFT] <= data_base_low_value[31:VRB_PACKET_SHIFT];
        VRB_REG_DATA_BASE_HI: data_base[63:32] <= data_base_high_value;
        VRB_REG_TAG_BASE_LO: tag_base[31:4] <= tag_base_low_value[31:4];
        VRB_REG_TAG_BASE_HI: tag_base[63:32] <= tag_base_high_value;
        VRB_REG_RATIO: regs_ratio <= ratio_value[VRB_RATIO_W-1:0];
        VRB_REG_OFFSET_LO: regs_offset[31:0] <= offset_low_value;
        VRB_REG_OFFSET_HI: regs_offset[63:32] <= offset_high_value;
        VRB_REG_PRE: regs_pre <= pre_value;
        VRB_REG_POST: regs_post <= post_value;
        VRB_REG_WAIT_LIMIT: regs_wait_limit <= wait_limit_value;
        VRB_REG_IRQ_ENABLE: irq_enable <= irq_enable_value[VRB_IRQ_W-1:0];
        default: ;
      endcase
    end
  end

  // Interrupts
  wire [VRB_IRQ_W-1:0] irq_set;
  assign irq_set[VRB_IRQ_DUMP]  = dump_cnt_dump;
  assign irq_set[VRB_IRQ_DROP]  = in_cnt_room || trig_cnt_drop;
  assign irq_set[VRB_IRQ_ERROR] = wr_cnt_err || rd_cnt_rd_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {VRB_IRQ_W{1'b0}};
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status & irq_enable);

  // Read path
  reg read_busy;
  reg [WORD_W-1:0] read_word;
  reg read_ok;
  reg read_table;
  reg table_read_pending;
  reg table_read_done;
  reg [VRB_CHANNEL_W-1:0] table_read_index;

  assign s_axil_arready = axil_live && !read_busy && !s_axil_rvalid;

  wire ar_take = s_axil_arvalid && s_axil_arready;
  wire [WORD_W-1:0] ar_word = s_axil_araddr[VRB_AXIL_ADDR_W-1:2];
  wire ar_table = byte_address(ar_word) == VRB_REG_DELAY_DATA;
  wire ar_ok = is_mapped(ar_word) && (!ar_table || idle);
  wire table_read_accept = ar_take && ar_table && idle;

  // A write that commits to the table takes its port first, and a table read then waits a
  // clock. The read uses the index as the write leaves it, as if the write came first.
  wire table_read_wanted = table_read_accept || table_read_pending;
  wire table_read_issue = table_read_wanted && !table_write;

  // Counters sit at word 0x40 up, so the low bits of the word number a counter or a named slot
  wire read_counter = read_word >= WORD_FIRST_COUNTER;
  wire [SLOT_W-1:0] read_slot = read_word[SLOT_W-1:0];
  wire [VRB_AXIL_DATA_W-1:0] read_value = read_counter ?
      counter_words[read_slot*COUNTER_W+:COUNTER_W] : named_words[read_slot*VRB_AXIL_DATA_W+:32];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy <= 1'b0;
      read_word <= {WORD_W{1'b0}};
      read_ok <= 1'b0;
      read_table <= 1'b0;
      table_read_pending <= 1'b0;
      table_read_done <= 1'b0;
      table_read_index <= {VRB_CHANNEL_W{1'b0}};
      s_axil_rvalid <= 1'b0;
      s_axil_rdata <= {VRB_AXIL_DATA_W{1'b0}};
      s_axil_rresp <= VRB_AXI_RESP_OKAY;
    end else begin
      table_read_pending <= table_read_wanted && !table_read_issue;
      table_read_done <= regs_delay_re;

      if (ar_take) begin
        read_busy <= 1'b1;
        read_word <= ar_word;
        read_ok <= ar_ok;
        read_table <= ar_table && ar_ok;
        table_read_index <= delay_index_next;
      end else if (read_busy && (!read_table || table_read_done)) begin
        read_busy <= 1'b0;
        s_axil_rvalid <= 1'b1;
        s_axil_rresp <= read_ok ? VRB_AXI_RESP_OKAY : VRB_AXI_RESP_SLVERR;
        if (!read_ok) begin
          s_axil_rdata <= {VRB_AXIL_DATA_W{1'b0}};
        end else if (read_table) begin
          s_axil_rdata <= {
            {(VRB_AXIL_DATA_W - VRB_DELAY_W) {trig_delay_rdata[VRB_DELAY_W-1]}}, trig_delay_rdata
          };
        end else begin
          s_axil_rdata <= read_value;
        end
      end

      if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  // Delay table port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_delay_we <= 1'b0;
      regs_delay_re <= 1'b0;
      regs_delay_addr <= {VRB_CHANNEL_W{1'b0}};
      regs_delay_wdata <= {VRB_DELAY_W{1'b0}};
    end else begin
      regs_delay_we <= table_write;
      regs_delay_re <= table_read_issue;
      if (table_write) begin
        regs_delay_addr  <= delay_index;
        regs_delay_wdata <= wr_data[VRB_DELAY_W-1:0];
      end else if (table_read_pending) begin
        regs_delay_addr <= table_read_index;
      end else if (table_read_accept) begin
        regs_delay_addr <= delay_index_next;
      end
    end
  end

  // Protection and byte-offset bits carry no meaning here
  wire unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

endmodule

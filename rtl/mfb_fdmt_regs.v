// FDMT front end registers: AXI4-Lite slave, configuration, plan and mask windows, counters and
// interrupt. A write is checked and committed at the clock edge at which the later of its two
// channels is accepted, and its response is offered from that edge. Setting the enable checks
// the declared plan totals against the build's capacities in the same edge. Reads answer a clock
// after their address, or two clocks after it for the mask window, which lives in the input unit.
module mfb_fdmt_regs (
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
    regs_active_beams,
    regs_active_trials,
    regs_out_offset,
    regs_out_shift,
    regs_fill,
    regs_base,
    regs_plan_we,
    regs_plan_table,
    regs_plan_entry,
    regs_plan_data,
    regs_mask_we,
    regs_mask_waddr,
    regs_mask_wdata,
    regs_mask_wstrb,
    regs_mask_re,
    regs_mask_raddr,
    regs_mask_swap,
    in_mask_rdata,
    in_mask_bank,
    in_swap_pending,
    in_idle,
    tree_idle,
    turn_idle,
    sum_idle,
    out_idle,
    in_cnt_spectra,
    in_cnt_restart,
    in_cnt_gap,
    in_cnt_short,
    in_cnt_long,
    in_cnt_range,
    in_cnt_discard,
    in_cnt_overflow,
    tree_cnt_plan_err,
    turn_cnt_werr,
    sum_cnt_sets,
    sum_cnt_drop_restart,
    sum_cnt_drop_swap,
    sum_cnt_drop_overtake,
    sum_cnt_drop_error,
    sum_cnt_drop_disable,
    sum_cnt_saturate,
    sum_cnt_plan_err,
    sum_cnt_rerr
);

  `include "mfb_fdmt_defs.vh"

  localparam DATA_W = FDMT_AXIL_DATA_W;
  localparam WORD_W = FDMT_AXIL_ADDR_W - 2;
  localparam COUNTER_W = 32;
  localparam STEP_W = 5;
  localparam TREE_ERR_W = 4;
  localparam SLOTS = 32;
  localparam SLOT_W = 5;
  localparam MASK_WORD_W = (FDMT_MASK_WORDS > 1) ? $clog2(FDMT_MASK_WORDS) : 1;
  localparam PLAN_INDEX_W = FDMT_PI_TABLE_LSB + FDMT_TABLE_W;
  localparam BASE_SHIFT = 12;
  localparam ROWS_W = 16;
  localparam [1:0] MASK_READ_WAIT = 2'd2;

  // Word numbers of the address map
  localparam [WORD_W-1:0] WORD_ID = FDMT_REG_ID[11:2];
  localparam [WORD_W-1:0] WORD_LAST_PLAIN = FDMT_REG_PLAN_WINDOW[11:2];
  localparam [WORD_W-1:0] WORD_FIRST_ROWS = FDMT_REG_PLAN_ROWS[11:2];
  localparam [WORD_W-1:0] WORD_LAST_ROWS = WORD_FIRST_ROWS + FDMT_LEVELS;
  localparam [WORD_W-1:0] WORD_IRQ_ENABLE = FDMT_REG_IRQ_ENABLE[11:2];
  localparam [WORD_W-1:0] WORD_IRQ_STATUS = FDMT_REG_IRQ_STATUS[11:2];
  localparam [WORD_W-1:0] WORD_FIRST_COUNTER = FDMT_REG_COUNTERS[11:2];
  localparam [WORD_W-1:0] WORD_LAST_COUNTER = WORD_FIRST_COUNTER + FDMT_COUNTERS - 1;
  localparam [WORD_W-1:0] WORD_FIRST_MASK = FDMT_REG_MASK[11:2];
  localparam [WORD_W-1:0] MASK_WORDS = FDMT_MASK_WORDS[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_LAST_MASK = WORD_FIRST_MASK + MASK_WORDS - 1'b1;

  // Build words
  localparam [7:0] SIZE_BEAMS = FDMT_BEAMS;
  localparam [15:0] SIZE_CHANNELS = FDMT_CHANNELS;
  localparam [15:0] SIZE_TRIALS = FDMT_TRIALS;
  localparam [15:0] SIZE_BLOCK = FDMT_BLOCK;
  localparam [7:0] SIZE_LEVELS = FDMT_LEVELS;
  localparam [7:0] SIZE_SUBBANDS = FDMT_SUBBANDS;
  localparam [15:0] SIZE_CACHE = FDMT_CACHE_BEATS;
  localparam [7:0] SIZE_LARGE = FDMT_BUILD_LARGE;

  // Reset values and limits
  localparam [FDMT_ACTIVE_BEAMS_W-1:0] BEAMS_MAX = FDMT_BEAMS;
  localparam [FDMT_ACTIVE_TRIALS_W-1:0] TRIALS_MAX = FDMT_TRIALS;
  localparam [FDMT_WINDOW_W-1:0] WINDOW_MAX = FDMT_CACHE_BEATS;
  localparam [FDMT_ENTRY_W-1:0] ENTRY_STEP = 1;
  localparam [FDMT_ENTRY_W-1:0] ENTRIES_INIT = FDMT_CHANNELS;
  localparam [FDMT_ENTRY_W-1:0] ENTRIES_STAGE2 = FDMT_SUBBANDS;
  localparam [FDMT_PE_INIT_W-1:0] INIT_MAX = FDMT_INIT_MAX;
  localparam [FDMT_Q16_W-1:0] Q16_ONE = FDMT_Q16_ONE;

  input wire clk;
  input wire rst_n;

  // AXI4-Lite slave
  input wire [FDMT_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [FDMT_AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output reg [1:0] s_axil_bresp;
  output reg s_axil_bvalid;
  input wire s_axil_bready;
  input wire [FDMT_AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output reg [FDMT_AXIL_DATA_W-1:0] s_axil_rdata;
  output reg [1:0] s_axil_rresp;
  output reg s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;

  // Configuration
  output reg regs_enable;
  output reg [FDMT_ACTIVE_BEAMS_W-1:0] regs_active_beams;
  output reg [FDMT_ACTIVE_TRIALS_W-1:0] regs_active_trials;
  output reg [FDMT_OFFSET_W-1:0] regs_out_offset;
  output reg [FDMT_SHIFT_W-1:0] regs_out_shift;
  output reg [FDMT_VALUE_W-1:0] regs_fill;
  output wire [FDMT_AXI_ADDR_W-1:0] regs_base;

  // Plan write port
  output reg regs_plan_we;
  output reg [FDMT_TABLE_W-1:0] regs_plan_table;
  output reg [FDMT_ENTRY_W-1:0] regs_plan_entry;
  output reg [FDMT_PE_W-1:0] regs_plan_data;

  // Mask window and swap
  output reg regs_mask_we;
  output reg [MASK_WORD_W-1:0] regs_mask_waddr;
  output reg [DATA_W-1:0] regs_mask_wdata;
  output reg [3:0] regs_mask_wstrb;
  output reg regs_mask_re;
  output reg [MASK_WORD_W-1:0] regs_mask_raddr;
  output reg regs_mask_swap;
  input wire [DATA_W-1:0] in_mask_rdata;
  input wire in_mask_bank;
  input wire in_swap_pending;

  // Unit state
  input wire in_idle;
  input wire tree_idle;
  input wire turn_idle;
  input wire sum_idle;
  input wire out_idle;

  // Counter events
  input wire in_cnt_spectra;
  input wire in_cnt_restart;
  input wire in_cnt_gap;
  input wire in_cnt_short;
  input wire in_cnt_long;
  input wire in_cnt_range;
  input wire in_cnt_discard;
  input wire in_cnt_overflow;
  input wire [TREE_ERR_W-1:0] tree_cnt_plan_err;
  input wire turn_cnt_werr;
  input wire sum_cnt_sets;
  input wire sum_cnt_drop_restart;
  input wire sum_cnt_drop_swap;
  input wire sum_cnt_drop_overtake;
  input wire sum_cnt_drop_error;
  input wire sum_cnt_drop_disable;
  input wire sum_cnt_saturate;
  input wire sum_cnt_plan_err;
  input wire sum_cnt_rerr;

  reg [FDMT_AXI_ADDR_W-1:BASE_SHIFT] base;
  reg [PLAN_INDEX_W-1:0] plan_index;
  reg [FDMT_WINDOW_W-1:0] plan_window;
  reg [ROWS_W-1:0] plan_rows[0:FDMT_LEVELS];
  reg plan_refused;
  reg write_error;
  reg read_error;
  reg [FDMT_IRQ_W-1:0] irq_enable;
  reg [FDMT_IRQ_W-1:0] irq_status;

  assign regs_base = {base, {BASE_SHIFT{1'b0}}};

  // Block state
  wire units_idle = in_idle && tree_idle && turn_idle && sum_idle && out_idle;
  wire idle = !regs_enable && units_idle;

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
      is_mapped = (word <= WORD_LAST_PLAIN) ||
          (word >= WORD_FIRST_ROWS && word <= WORD_LAST_ROWS) || (word == WORD_IRQ_ENABLE) ||
          (word == WORD_IRQ_STATUS) ||
          (word >= WORD_FIRST_COUNTER && word <= WORD_LAST_COUNTER) ||
          (word >= WORD_FIRST_MASK && word <= WORD_LAST_MASK);
    end
  endfunction

  function is_mask;
    input [WORD_W-1:0] word;
    begin
      is_mask = (word >= WORD_FIRST_MASK && word <= WORD_LAST_MASK);
    end
  endfunction

  function is_rows;
    input [WORD_W-1:0] word;
    begin
      is_rows = (word >= WORD_FIRST_ROWS && word <= WORD_LAST_ROWS);
    end
  endfunction

  function [FDMT_AXIL_ADDR_W-1:0] byte_address;
    input [WORD_W-1:0] word;
    begin
      byte_address = {word, 2'b00};
    end
  endfunction

  // Bit position of a register's word in the read vector, from bits 6:2 of its address
  function integer slot;
    input [SLOT_W-1:0] number;
    begin
      slot = number * DATA_W;
    end
  endfunction

  // Declared plan totals against the build's capacities
  reg plan_fits;
  integer level;

  always @* begin
    plan_fits = (plan_window != {FDMT_WINDOW_W{1'b0}}) && (plan_window <= WINDOW_MAX);
    for (level = 0; level <= FDMT_LEVELS; level = level + 1) begin
      if (plan_rows[level] == {ROWS_W{1'b0}} || plan_rows[level] > FDMT_ROWS_CAP[16*level+:16]) begin
        plan_fits = 1'b0;
      end
    end
  end

  // Readable value of every named register, one word per slot
  reg [SLOTS*DATA_W-1:0] named_words;
  integer rows_slot;

  always @* begin
    named_words = {(SLOTS * DATA_W) {1'b0}};
    named_words[slot(FDMT_REG_ID[SLOT_W+1:2])+:32] = {FDMT_ID_MAGIC, SIZE_LARGE, FDMT_ID_VERSION};
    named_words[slot(FDMT_REG_SIZE0[SLOT_W+1:2])+:32] = {8'd0, SIZE_CHANNELS, SIZE_BEAMS};
    named_words[slot(FDMT_REG_SIZE1[SLOT_W+1:2])+:32] = {SIZE_BLOCK, SIZE_TRIALS};
    named_words[slot(FDMT_REG_SIZE2[SLOT_W+1:2])+:32] = {SIZE_CACHE, SIZE_SUBBANDS, SIZE_LEVELS};
    named_words[slot(FDMT_REG_CTRL[SLOT_W+1:2])+FDMT_CTRL_ENABLE] = regs_enable;
    named_words[slot(FDMT_REG_CTRL[SLOT_W+1:2])+FDMT_CTRL_SWAP] = in_swap_pending;
    named_words[slot(FDMT_REG_STATUS[SLOT_W+1:2])+FDMT_STATUS_IDLE] = idle;
    named_words[slot(FDMT_REG_STATUS[SLOT_W+1:2])+FDMT_STATUS_BANK] = in_mask_bank;
    named_words[slot(FDMT_REG_STATUS[SLOT_W+1:2])+FDMT_STATUS_PENDING] = in_swap_pending;
    named_words[slot(FDMT_REG_STATUS[SLOT_W+1:2])+FDMT_STATUS_ENABLED] = regs_enable;
    named_words[slot(FDMT_REG_STATUS[SLOT_W+1:2])+FDMT_STATUS_PLAN] = plan_refused;
    named_words[slot(FDMT_REG_STATUS[SLOT_W+1:2])+FDMT_STATUS_WERR] = write_error;
    named_words[slot(FDMT_REG_STATUS[SLOT_W+1:2])+FDMT_STATUS_RERR] = read_error;
    named_words[slot(FDMT_REG_ACTIVE[SLOT_W+1:2])+FDMT_ACTIVE_BEAMS_LSB+:FDMT_ACTIVE_BEAMS_W] =
        regs_active_beams;
    named_words[slot(FDMT_REG_ACTIVE[SLOT_W+1:2])+FDMT_ACTIVE_TRIALS_LSB+:FDMT_ACTIVE_TRIALS_W] =
        regs_active_trials;
    named_words[slot(FDMT_REG_OUT_OFFSET[SLOT_W+1:2])+:FDMT_OFFSET_W] = regs_out_offset;
    named_words[slot(FDMT_REG_OUT_SHIFT[SLOT_W+1:2])+:FDMT_SHIFT_W] = regs_out_shift;
    named_words[slot(FDMT_REG_FILL[SLOT_W+1:2])+:FDMT_VALUE_W] = regs_fill;
    named_words[slot(FDMT_REG_BASE_LO[SLOT_W+1:2])+BASE_SHIFT+:32-BASE_SHIFT] = base[31:BASE_SHIFT];
    named_words[slot(FDMT_REG_BASE_HI[SLOT_W+1:2])+:32] = base[63:32];
    named_words[slot(FDMT_REG_PLAN_INDEX[SLOT_W+1:2])+:PLAN_INDEX_W] = plan_index;
    named_words[slot(FDMT_REG_PLAN_WINDOW[SLOT_W+1:2])+:FDMT_WINDOW_W] = plan_window;
    for (rows_slot = 0; rows_slot <= FDMT_LEVELS; rows_slot = rows_slot + 1) begin
      named_words[slot(FDMT_REG_PLAN_ROWS[SLOT_W+1:2])+rows_slot*DATA_W+:ROWS_W] =
          plan_rows[rows_slot];
    end
    named_words[slot(FDMT_REG_IRQ_ENABLE[SLOT_W+1:2])+:FDMT_IRQ_W] = irq_enable;
    named_words[slot(FDMT_REG_IRQ_STATUS[SLOT_W+1:2])+:FDMT_IRQ_W] = irq_status;
  end

  // Write channels
  // A channel is held until the other arrives. Neither is taken while a response waits, so a
  // write always completes at the edge of a handshake.
  reg aw_held;
  reg [WORD_W-1:0] aw_word_q;
  reg w_held;
  reg [DATA_W-1:0] w_data_q;
  reg [3:0] w_strb_q;

  assign s_axil_awready = axil_live && !aw_held && !s_axil_bvalid;
  assign s_axil_wready  = axil_live && !w_held && !s_axil_bvalid;

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire wr_accept = (aw_held || aw_take) && (w_held || w_take);

  wire [WORD_W-1:0] wr_word = aw_held ? aw_word_q : s_axil_awaddr[FDMT_AXIL_ADDR_W-1:2];
  wire [DATA_W-1:0] wr_data = w_held ? w_data_q : s_axil_wdata;
  wire [3:0] wr_strb = w_held ? w_strb_q : s_axil_wstrb;
  wire [FDMT_AXIL_ADDR_W-1:0] wr_address = byte_address(wr_word);

  wire [DATA_W-1:0] wr_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};

  // Each register merges the strobed bytes with its own value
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
  wire [DATA_W-1:0] active_value = merge(
      named_words[slot(FDMT_REG_ACTIVE[SLOT_W+1:2])+:32], wr_data, wr_mask
  );
  wire [DATA_W-1:0] offset_value = merge(
      {{(DATA_W - FDMT_OFFSET_W) {1'b0}}, regs_out_offset}, wr_data, wr_mask
  );
  wire [DATA_W-1:0] shift_value = merge(
      {{(DATA_W - FDMT_SHIFT_W) {1'b0}}, regs_out_shift}, wr_data, wr_mask
  );
  wire [DATA_W-1:0] fill_value = merge(
      {{(DATA_W - FDMT_VALUE_W) {1'b0}}, regs_fill}, wr_data, wr_mask
  );
  wire [DATA_W-1:0] base_low_value = merge(
      {base[31:BASE_SHIFT], {BASE_SHIFT{1'b0}}}, wr_data, wr_mask
  );
  wire [DATA_W-1:0] base_high_value = merge(base[63:32], wr_data, wr_mask);
  wire [DATA_W-1:0] index_value = merge(
      {{(DATA_W - PLAN_INDEX_W) {1'b0}}, plan_index}, wr_data, wr_mask
  );
  wire [DATA_W-1:0] window_value = merge(
      {{(DATA_W - FDMT_WINDOW_W) {1'b0}}, plan_window}, wr_data, wr_mask
  );
  wire [DATA_W-1:0] irq_enable_value = merge(
      {{(DATA_W - FDMT_IRQ_W) {1'b0}}, irq_enable}, wr_data, wr_mask
  );
  /* verilator lint_on UNUSEDSIGNAL */

  // Plan entry checks. The window reads as zero, so bytes without a strobe are taken as zero.
  wire [FDMT_TABLE_W-1:0] index_table = plan_index[FDMT_PI_TABLE_LSB+:FDMT_TABLE_W];
  wire [FDMT_ENTRY_W-1:0] index_entry = plan_index[FDMT_PI_ENTRY_LSB+:FDMT_ENTRY_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W-1:0] plan_value = merge({DATA_W{1'b0}}, wr_data, wr_mask);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FDMT_PE_INIT_W-1:0] value_init = plan_value[FDMT_PE_INIT_LSB+:FDMT_PE_INIT_W];
  wire [FDMT_Q16_W-1:0] value_ratio = plan_value[FDMT_PE_RATIO_LSB+:FDMT_Q16_W];
  wire [FDMT_NROWS_W-1:0] value_rows = plan_value[FDMT_PE_ROWS_LSB+:FDMT_NROWS_W];
  reg plan_entry_ok;
  integer merge_level;

  always @* begin
    plan_entry_ok = 1'b0;
    if (index_table == FDMT_TABLE_INIT) begin
      plan_entry_ok = (index_entry < ENTRIES_INIT) && (value_init != {FDMT_PE_INIT_W{1'b0}}) &&
          (value_init <= INIT_MAX);
    end
    if (index_table == FDMT_TABLE_ROW || index_table == FDMT_TABLE_OFFSET) begin
      plan_entry_ok = (index_entry < ENTRIES_STAGE2) && (value_ratio <= Q16_ONE);
    end
    for (merge_level = 1; merge_level <= FDMT_LEVELS; merge_level = merge_level + 1) begin
      if (index_table == merge_level[FDMT_TABLE_W-1:0]) begin
        plan_entry_ok = (index_entry < (FDMT_CHANNELS >> merge_level)) && (value_ratio <= Q16_ONE) &&
            (value_rows != {FDMT_NROWS_W{1'b0}}) && (value_rows <= 258 - (1 << merge_level));
      end
    end
  end

  // Write rules, against the state before the accepting edge
  wire [FDMT_ACTIVE_BEAMS_W-1:0] active_beams_value =
      active_value[FDMT_ACTIVE_BEAMS_LSB+:FDMT_ACTIVE_BEAMS_W];
  wire [FDMT_ACTIVE_TRIALS_W-1:0] active_trials_value =
      active_value[FDMT_ACTIVE_TRIALS_LSB+:FDMT_ACTIVE_TRIALS_W];
  wire active_ok = active_beams_value != {FDMT_ACTIVE_BEAMS_W{1'b0}} &&
      active_beams_value <= BEAMS_MAX && active_trials_value != {FDMT_ACTIVE_TRIALS_W{1'b0}} &&
      active_trials_value <= TRIALS_MAX;
  wire wr_sets_enable = wr_strb[0] && wr_data[FDMT_CTRL_ENABLE];
  wire enable_refused = wr_sets_enable && !regs_enable && (!idle || !plan_fits);
  wire wr_is_mask = is_mask(wr_word);
  wire wr_is_rows = is_rows(wr_word);
  reg wr_allowed;

  always @* begin
    if (wr_is_mask) begin
      wr_allowed = !in_swap_pending;
    end else if (wr_is_rows) begin
      wr_allowed = idle;
    end else begin
      case (wr_address)
        FDMT_REG_CTRL: wr_allowed = !enable_refused;
        FDMT_REG_ACTIVE: wr_allowed = idle && active_ok;
        FDMT_REG_OUT_OFFSET, FDMT_REG_OUT_SHIFT, FDMT_REG_FILL, FDMT_REG_BASE_LO,
            FDMT_REG_BASE_HI, FDMT_REG_PLAN_INDEX, FDMT_REG_PLAN_WINDOW:
        wr_allowed = idle;
        FDMT_REG_PLAN_DATA: wr_allowed = idle && plan_entry_ok;
        FDMT_REG_IRQ_ENABLE, FDMT_REG_IRQ_STATUS: wr_allowed = 1'b1;
        default: wr_allowed = 1'b0;
      endcase
    end
  end

  // A refused write commits to the read-only ID word, which holds nothing
  wire wr_commit = wr_accept && wr_allowed;
  wire [WORD_W-1:0] commit_word = wr_commit ? wr_word : WORD_ID;
  wire [FDMT_AXIL_ADDR_W-1:0] commit_address = byte_address(commit_word);
  wire ctrl_write = (commit_address == FDMT_REG_CTRL) && wr_strb[0];
  wire enable_rise = ctrl_write && wr_data[FDMT_CTRL_ENABLE] && !regs_enable;
  wire swap_request = ctrl_write && wr_data[FDMT_CTRL_SWAP] && !in_swap_pending;
  // The plan window's writes are decoded from the address and their own rule, like the
  // configuration below, to keep the enable rule's strobe check off the plan port
  wire plan_write = wr_accept && idle && (wr_address == FDMT_REG_PLAN_DATA) && plan_entry_ok;
  wire plan_index_write = wr_accept && idle && (wr_address == FDMT_REG_PLAN_INDEX);
  wire mask_write = wr_accept && wr_is_mask && !in_swap_pending;
  wire rows_write = wr_accept && idle && wr_is_rows;
  wire active_write = wr_accept && idle && (wr_address == FDMT_REG_ACTIVE) && active_ok;
  wire [FDMT_IRQ_W-1:0] irq_clear = (commit_address == FDMT_REG_IRQ_STATUS) ?
      (wr_data[FDMT_IRQ_W-1:0] & wr_mask[FDMT_IRQ_W-1:0]) : {FDMT_IRQ_W{1'b0}};

  // A refused enable for a plan that does not fit is reported in status and interrupt
  wire plan_refusal = wr_accept && (wr_address == FDMT_REG_CTRL) && wr_sets_enable &&
      !regs_enable && !plan_fits;

  // The clear is decoded from the write itself rather than from commit_address, because the
  // address arrives late from the port and the clear fans out to every counter bit.
  wire counter_clear = wr_accept && (wr_address == FDMT_REG_CTRL) && wr_strb[0] &&
      wr_data[FDMT_CTRL_CLEAR] && !enable_refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      aw_word_q <= {WORD_W{1'b0}};
      w_held <= 1'b0;
      w_data_q <= {DATA_W{1'b0}};
      w_strb_q <= 4'd0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp <= FDMT_AXI_RESP_OKAY;
    end else begin
      if (wr_accept) begin
        aw_held <= 1'b0;
        w_held <= 1'b0;
        s_axil_bvalid <= 1'b1;
        s_axil_bresp <= wr_allowed ? FDMT_AXI_RESP_OKAY : FDMT_AXI_RESP_SLVERR;
      end else begin
        if (aw_take) begin
          aw_held   <= 1'b1;
          aw_word_q <= s_axil_awaddr[FDMT_AXIL_ADDR_W-1:2];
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
      regs_active_beams <= BEAMS_MAX;
      regs_active_trials <= TRIALS_MAX;
      regs_out_offset <= {FDMT_OFFSET_W{1'b0}};
      regs_out_shift <= {FDMT_SHIFT_W{1'b0}};
      regs_fill <= {FDMT_VALUE_W{1'b0}};
      base <= {(FDMT_AXI_ADDR_W - BASE_SHIFT) {1'b0}};
      plan_window <= {FDMT_WINDOW_W{1'b0}};
      irq_enable <= {FDMT_IRQ_W{1'b0}};
    end else begin
      case (commit_address)
        FDMT_REG_CTRL: begin
          if (wr_strb[0]) begin
            regs_enable <= wr_data[FDMT_CTRL_ENABLE];
          end
        end
        default: ;
      endcase
      if (active_write) begin
        regs_active_beams  <= active_beams_value;
        regs_active_trials <= active_trials_value;
      end

      // These rules read no strobe, so their writes are decoded from the address and not from
      // commit_address, which waits on the enable rule's strobe check
      if (wr_accept && (idle || (wr_address == FDMT_REG_IRQ_ENABLE))) begin
        case (wr_address)
          FDMT_REG_OUT_OFFSET: regs_out_offset <= offset_value[FDMT_OFFSET_W-1:0];
          FDMT_REG_OUT_SHIFT: regs_out_shift <= shift_value[FDMT_SHIFT_W-1:0];
          FDMT_REG_FILL: regs_fill <= fill_value[FDMT_VALUE_W-1:0];
          FDMT_REG_BASE_LO: base[31:BASE_SHIFT] <= base_low_value[31:BASE_SHIFT];
          FDMT_REG_BASE_HI: base[63:32] <= base_high_value;
          FDMT_REG_PLAN_WINDOW: plan_window <= window_value[FDMT_WINDOW_W-1:0];
          FDMT_REG_IRQ_ENABLE: irq_enable <= irq_enable_value[FDMT_IRQ_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // Declared row totals
  genvar rows_level;
  generate
    for (rows_level = 0; rows_level <= FDMT_LEVELS; rows_level = rows_level + 1) begin : g_rows
      localparam [WORD_W-1:0] ROWS_WORD = WORD_FIRST_ROWS + rows_level;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [DATA_W-1:0] rows_value = merge(
          {{(DATA_W - ROWS_W) {1'b0}}, plan_rows[rows_level]}, wr_data, wr_mask
      );
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          plan_rows[rows_level] <= {ROWS_W{1'b0}};
        end else if (rows_write && wr_word == ROWS_WORD) begin
          plan_rows[rows_level] <= rows_value[ROWS_W-1:0];
        end
      end
    end
  endgenerate

  // Plan window: a data write stores the entry at the index and steps the entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_index <= {PLAN_INDEX_W{1'b0}};
      regs_plan_we <= 1'b0;
      regs_plan_table <= {FDMT_TABLE_W{1'b0}};
      regs_plan_entry <= {FDMT_ENTRY_W{1'b0}};
      regs_plan_data <= {FDMT_PE_W{1'b0}};
    end else begin
      regs_plan_we <= plan_write;
      if (plan_write) begin
        regs_plan_table <= plan_index[FDMT_PI_TABLE_LSB+:FDMT_TABLE_W];
        regs_plan_entry <= plan_index[FDMT_PI_ENTRY_LSB+:FDMT_ENTRY_W];
        regs_plan_data <= plan_value[FDMT_PE_W-1:0];
        plan_index[FDMT_PI_ENTRY_LSB+:FDMT_ENTRY_W] <=
            plan_index[FDMT_PI_ENTRY_LSB+:FDMT_ENTRY_W] + ENTRY_STEP;
      end else if (plan_index_write) begin
        plan_index <= index_value[PLAN_INDEX_W-1:0];
      end
    end
  end

  // Mask writes and the swap request. The input unit keeps the pending swap, and sets it at the
  // edge after the request, which is before the next write can be accepted.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_mask_we <= 1'b0;
      regs_mask_waddr <= {MASK_WORD_W{1'b0}};
      regs_mask_wdata <= {DATA_W{1'b0}};
      regs_mask_wstrb <= 4'd0;
      regs_mask_swap <= 1'b0;
    end else begin
      regs_mask_we   <= mask_write;
      regs_mask_swap <= swap_request;
      if (mask_write) begin
        regs_mask_waddr <= wr_word[MASK_WORD_W-1:0];
        regs_mask_wdata <= wr_data;
        regs_mask_wstrb <= wr_strb;
      end
    end
  end

  // Status and interrupts
  reg idle_q;
  wire [FDMT_IRQ_W-1:0] irq_set;
  wire drop_event = sum_cnt_drop_restart || sum_cnt_drop_swap || sum_cnt_drop_overtake ||
      sum_cnt_drop_error || sum_cnt_drop_disable;

  assign irq_set[FDMT_IRQ_PLAN] = plan_refusal;
  assign irq_set[FDMT_IRQ_WERR] = turn_cnt_werr;
  assign irq_set[FDMT_IRQ_RERR] = sum_cnt_rerr;
  assign irq_set[FDMT_IRQ_DROP] = drop_event;
  assign irq_set[FDMT_IRQ_OVERFLOW] = in_cnt_overflow;
  assign irq_set[FDMT_IRQ_IDLE] = idle && !idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
      plan_refused <= 1'b0;
      write_error <= 1'b0;
      read_error <= 1'b0;
      irq_status <= {FDMT_IRQ_W{1'b0}};
    end else begin
      idle_q <= idle;
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      if (plan_refusal) begin
        plan_refused <= 1'b1;
      end else if (enable_rise) begin
        plan_refused <= 1'b0;
      end
      if (turn_cnt_werr) begin
        write_error <= 1'b1;
      end else if (enable_rise) begin
        write_error <= 1'b0;
      end
      if (sum_cnt_rerr) begin
        read_error <= 1'b1;
      end else if (enable_rise) begin
        read_error <= 1'b0;
      end
    end
  end

  assign irq = |(irq_status & irq_enable);

  // Counters
  function [STEP_W-1:0] single;
    input event_pulse;
    begin
      single = {{(STEP_W - 1) {1'b0}}, event_pulse};
    end
  endfunction

  wire [FDMT_COUNTERS*STEP_W-1:0] count_step;
  wire [COUNTER_W-1:0] count_value;
  reg [4:0] count_index;

  assign count_step[FDMT_CNT_SPECTRA*STEP_W+:STEP_W] = single(in_cnt_spectra);
  assign count_step[FDMT_CNT_RESTART*STEP_W+:STEP_W] = single(in_cnt_restart);
  assign count_step[FDMT_CNT_GAP*STEP_W+:STEP_W] = single(in_cnt_gap);
  assign count_step[FDMT_CNT_SHORT*STEP_W+:STEP_W] = single(in_cnt_short);
  assign count_step[FDMT_CNT_LONG*STEP_W+:STEP_W] = single(in_cnt_long);
  assign count_step[FDMT_CNT_RANGE*STEP_W+:STEP_W] = single(in_cnt_range);
  assign count_step[FDMT_CNT_DISCARD*STEP_W+:STEP_W] = single(in_cnt_discard);
  assign count_step[FDMT_CNT_OVERFLOW*STEP_W+:STEP_W] = single(in_cnt_overflow);
  assign count_step[FDMT_CNT_SETS*STEP_W+:STEP_W] = single(sum_cnt_sets);
  assign count_step[FDMT_CNT_DROP_RESTART*STEP_W+:STEP_W] = single(sum_cnt_drop_restart);
  assign count_step[FDMT_CNT_DROP_SWAP*STEP_W+:STEP_W] = single(sum_cnt_drop_swap);
  assign count_step[FDMT_CNT_DROP_OVERTAKE*STEP_W+:STEP_W] = single(sum_cnt_drop_overtake);
  assign count_step[FDMT_CNT_DROP_ERROR*STEP_W+:STEP_W] = single(sum_cnt_drop_error);
  assign count_step[FDMT_CNT_DROP_DISABLE*STEP_W+:STEP_W] = single(sum_cnt_drop_disable);
  assign count_step[FDMT_CNT_SATURATE*STEP_W+:STEP_W] = single(sum_cnt_saturate);
  assign count_step[FDMT_CNT_PLAN_ERR*STEP_W+:STEP_W] =
      {{(STEP_W - TREE_ERR_W) {1'b0}}, tree_cnt_plan_err} + single(
      sum_cnt_plan_err
  );
  assign count_step[FDMT_CNT_AXI_WERR*STEP_W+:STEP_W] = single(turn_cnt_werr);
  assign count_step[FDMT_CNT_AXI_RERR*STEP_W+:STEP_W] = single(sum_cnt_rerr);

  mfb_fdmt_regs_count #(
      .STEP_W(STEP_W)
  ) u_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_clear(counter_clear),
      .count_step (count_step),
      .count_index(count_index),
      .count_value(count_value)
  );

  // Read path
  reg read_busy;
  reg [WORD_W-1:0] read_word;
  reg read_ok;
  reg read_mask;
  reg [1:0] mask_wait;

  assign s_axil_arready = axil_live && !read_busy && !s_axil_rvalid;

  wire ar_take = s_axil_arvalid && s_axil_arready;
  wire [WORD_W-1:0] ar_word = s_axil_araddr[FDMT_AXIL_ADDR_W-1:2];
  wire ar_mask = is_mask(ar_word);

  // Counters sit at word 0x40 up and the named registers below word 0x20, so the low bits of
  // the word number a counter or a named slot
  wire read_counter = read_word >= WORD_FIRST_COUNTER;
  wire [SLOT_W-1:0] read_slot = read_word[SLOT_W-1:0];
  wire [DATA_W-1:0] read_value = read_counter ? count_value : named_words[read_slot*DATA_W+:32];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy <= 1'b0;
      read_word <= {WORD_W{1'b0}};
      read_ok <= 1'b0;
      read_mask <= 1'b0;
      mask_wait <= 2'd0;
      count_index <= 5'd0;
      regs_mask_re <= 1'b0;
      regs_mask_raddr <= {MASK_WORD_W{1'b0}};
      s_axil_rvalid <= 1'b0;
      s_axil_rdata <= {DATA_W{1'b0}};
      s_axil_rresp <= FDMT_AXI_RESP_OKAY;
    end else begin
      regs_mask_re <= ar_take && ar_mask;

      if (ar_take) begin
        read_busy <= 1'b1;
        read_word <= ar_word;
        read_ok <= is_mapped(ar_word);
        read_mask <= ar_mask;
        mask_wait <= 2'd0;
        count_index <= ar_word[4:0];
        if (ar_mask) begin
          regs_mask_raddr <= ar_word[MASK_WORD_W-1:0];
        end
      end else if (read_busy && read_mask && mask_wait != MASK_READ_WAIT - 2'd1) begin
        mask_wait <= mask_wait + 2'd1;
      end else if (read_busy) begin
        read_busy <= 1'b0;
        s_axil_rvalid <= 1'b1;
        s_axil_rresp <= read_ok ? FDMT_AXI_RESP_OKAY : FDMT_AXI_RESP_SLVERR;
        if (!read_ok) begin
          s_axil_rdata <= {DATA_W{1'b0}};
        end else if (read_mask) begin
          s_axil_rdata <= in_mask_rdata;
        end else begin
          s_axil_rdata <= read_value;
        end
      end

      if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  // Protection and byte-offset bits carry no meaning here
  wire unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

endmodule

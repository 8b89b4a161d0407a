// One merge level of the tree: pairs of sub-bands of the level above into sub-bands twice as wide.
//
// The write side takes the rows of one spectrum a clock each. Rows of a lower sub-band go to the
// half of the current-spectrum buffer that this spectrum fills, and rows of an upper sub-band to
// the beam's delay ring at the spectrum's slot, two rows to a ring word. Once a spectrum is
// complete, the read side walks the plan's output rows one a clock, with each row's split taken
// from a running product of its ratio, reads the lower operand from the buffer and the upper one
// from the ring at the split's shift, and queues their sum.
module mfb_fdmt_tree_merge (
    clk,
    rst_n,
    regs_plan_we,
    regs_plan_table,
    regs_plan_entry,
    regs_plan_data,
    src_row_valid,
    src_row_ready,
    src_row_value,
    src_row_first,
    src_row_last,
    src_row_odd,
    src_spec_beam,
    src_spec_index,
    src_spec_restart,
    merge_row_valid,
    merge_row_ready,
    merge_row_value,
    merge_row_first,
    merge_row_last,
    merge_row_odd,
    merge_spec_beam,
    merge_spec_index,
    merge_spec_restart,
    merge_plan_err,
    merge_idle_next
);

  `include "mfb_fdmt_defs.vh"

  parameter LEVEL = 1;

  localparam BW = FDMT_BEAM_W;
  localparam IW = FDMT_INDEX_W;
  localparam RW = FDMT_ROW_W;
  localparam NW = FDMT_NROWS_W;
  localparam QW = FDMT_Q16_W;
  localparam BANDS = FDMT_CHANNELS >> LEVEL;
  localparam BAND_W = (BANDS > 1) ? $clog2(BANDS) : 1;
  localparam ROWS_IN = FDMT_ROWS_CAP[16*(LEVEL-1)+:16];
  localparam LOWER_CAP = FDMT_LOWER_CAP[16*LEVEL+:16];
  localparam UPPER_CAP = FDMT_UPPER_CAP[16*LEVEL+:16];
  localparam PAIRS = (UPPER_CAP + 1) / 2;
  localparam LOWER_ADDR_W = $clog2(LOWER_CAP);
  localparam PAIR_W = $clog2(PAIRS);
  localparam SLOTS = FDMT_SHIFT_CAP[16*LEVEL+:16];
  localparam SLOT_W = $clog2(SLOTS);
  localparam BANK_BEAMS = (FDMT_BEAMS + 1) / 2;
  localparam BEAM_WORDS = PAIRS * SLOTS;
  localparam BANK_DEPTH = BANK_BEAMS * BEAM_WORDS;
  localparam RING_ADDR_W = $clog2(BANK_DEPTH);
  localparam ACC_W = NW + QW + 1;
  localparam SPLIT_W = ACC_W - 16;
  localparam NUM_W = SPLIT_W + 2;
  // Operand counts of level 1 are channel row counts
  localparam CW = (LEVEL == 1) ? FDMT_PE_INIT_W : NW;
  localparam CLSB = (LEVEL == 1) ? FDMT_PE_INIT_LSB : FDMT_PE_ROWS_LSB;
  localparam [3:0] TABLE_OWN = LEVEL;
  localparam [3:0] TABLE_SOURCE = LEVEL - 1;
  localparam [CW-1:0] INIT_MAX = FDMT_INIT_MAX;
  localparam SHIFT_MAX_NUM = SLOTS - 2;
  localparam [SPLIT_W-1:0] SHIFT_MAX = SHIFT_MAX_NUM[SPLIT_W-1:0];
  localparam [NUM_W-1:0] ROWS_LIMIT = ROWS_IN[NUM_W-1:0];
  localparam [NUM_W-1:0] LOWER_LIMIT = LOWER_CAP[NUM_W-1:0];
  localparam [NUM_W-1:0] UPPER_LIMIT = UPPER_CAP[NUM_W-1:0];
  localparam [RING_ADDR_W-1:0] BEAM_STEP = BEAM_WORDS[RING_ADDR_W-1:0];
  localparam [ACC_W-1:0] HALF = FDMT_Q16_HALF;
  localparam OUT_DEPTH = 8;
  localparam OUT_W = RW + 4;
  localparam [3:0] OUT_CREDITS = OUT_DEPTH;

  input wire clk;
  input wire rst_n;

  // Plan write port
  input wire regs_plan_we;
  input wire [FDMT_TABLE_W-1:0] regs_plan_table;
  // A level's tables are shorter than the entry field
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [FDMT_ENTRY_W-1:0] regs_plan_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [FDMT_PE_W-1:0] regs_plan_data;

  // Rows of the level above
  input wire src_row_valid;
  output wire src_row_ready;
  input wire [RW-1:0] src_row_value;
  input wire src_row_first;
  input wire src_row_last;
  input wire src_row_odd;
  input wire [BW-1:0] src_spec_beam;
  input wire [IW-1:0] src_spec_index;
  input wire src_spec_restart;

  // Rows of this level
  output wire merge_row_valid;
  input wire merge_row_ready;
  output wire [RW-1:0] merge_row_value;
  output wire merge_row_first;
  output wire merge_row_last;
  output wire merge_row_odd;
  output reg [BW-1:0] merge_spec_beam;
  output reg [IW-1:0] merge_spec_index;
  output reg merge_spec_restart;
  output reg merge_plan_err;
  output wire merge_idle_next;

  // Plan: ratio and row count of each output sub-band, and row counts of its two operands
  wire own_write = regs_plan_we && (regs_plan_table == TABLE_OWN);
  wire source_write = regs_plan_we && (regs_plan_table == TABLE_SOURCE);
  wire plan_flush = own_write || source_write;
  wire plan_pop;
  wire plan_valid;
  wire plan_first;
  wire plan_last;
  wire [FDMT_PE_W-1:0] plan_own;
  wire [CW-1:0] plan_upper;
  wire [CW-1:0] plan_lower;
  wire upper_valid;
  wire lower_valid;
  wire own_valid_next;
  wire upper_valid_next;
  wire lower_valid_next;
  wire [3:0] operand_flags;

  mfb_fdmt_tree_plan #(
      .WIDTH  (FDMT_PE_W),
      .ENTRIES(BANDS),
      .ADDR_W (BAND_W)
  ) u_plan_own (
      .clk            (clk),
      .rst_n          (rst_n),
      .plan_flush     (plan_flush),
      .plan_we        (own_write),
      .plan_waddr     (regs_plan_entry[BAND_W-1:0]),
      .plan_wdata     (regs_plan_data),
      .plan_pop       (plan_pop),
      .plan_valid     (plan_valid),
      .plan_valid_next(own_valid_next),
      .plan_data      (plan_own),
      .plan_first     (plan_first),
      .plan_last      (plan_last)
  );

  mfb_fdmt_tree_plan #(
      .WIDTH  (CW),
      .ENTRIES(BANDS),
      .ADDR_W (BAND_W)
  ) u_plan_upper (
      .clk            (clk),
      .rst_n          (rst_n),
      .plan_flush     (plan_flush),
      .plan_we        (source_write && !regs_plan_entry[0]),
      .plan_waddr     (regs_plan_entry[BAND_W:1]),
      .plan_wdata     (regs_plan_data[CLSB+:CW]),
      .plan_pop       (plan_pop),
      .plan_valid     (upper_valid),
      .plan_valid_next(upper_valid_next),
      .plan_data      (plan_upper),
      .plan_first     (operand_flags[0]),
      .plan_last      (operand_flags[1])
  );

  mfb_fdmt_tree_plan #(
      .WIDTH  (CW),
      .ENTRIES(BANDS),
      .ADDR_W (BAND_W)
  ) u_plan_lower (
      .clk            (clk),
      .rst_n          (rst_n),
      .plan_flush     (plan_flush),
      .plan_we        (source_write && regs_plan_entry[0]),
      .plan_waddr     (regs_plan_entry[BAND_W:1]),
      .plan_wdata     (regs_plan_data[CLSB+:CW]),
      .plan_pop       (plan_pop),
      .plan_valid     (lower_valid),
      .plan_valid_next(lower_valid_next),
      .plan_data      (plan_lower),
      .plan_first     (operand_flags[2]),
      .plan_last      (operand_flags[3])
  );

  // The plan port refuses counts out of range, but a table never written since power-up can
  // hold any value. Such counts are clamped as the level above clamped them when it made the
  // rows, so that every sub-band still has a row and no spectrum loses its last row.
  function [NW-1:0] operand_rows;
    input [CW-1:0] count;
    reg [NW-1:0] wide;
    begin
      wide = {NW{1'b0}};
      wide[CW-1:0] = count;
      if (count == {CW{1'b0}}) begin
        operand_rows = {{(NW - 1) {1'b0}}, 1'b1};
      end else if ((LEVEL == 1) && (count > INIT_MAX)) begin
        operand_rows = {NW{1'b0}};
        operand_rows[CW-1:0] = INIT_MAX;
      end else begin
        operand_rows = wide;
      end
    end
  endfunction

  wire [QW-1:0] plan_ratio = plan_own[FDMT_PE_RATIO_LSB+:QW];
  wire [NW-1:0] plan_rows = plan_own[FDMT_PE_ROWS_LSB+:NW];
  wire [NW-1:0] plan_last_row = (plan_rows == {NW{1'b0}}) ? {NW{1'b0}} : plan_rows - 1'b1;

  // Halves of the current-spectrum buffer
  reg [1:0] half_full;
  reg [1:0] half_issued;
  reg [BW-1:0] half_beam[0:1];
  reg [IW-1:0] half_index[0:1];
  reg half_restart[0:1];

  // Read side: row walk
  reg g_spec_half;
  reg g_valid;
  reg g_half;
  reg [QW-1:0] g_ratio;
  reg [NW-1:0] g_last_row;
  reg [NW-1:0] g_row;
  reg [ACC_W-1:0] g_acc;
  reg [NUM_W-1:0] g_lower_base;
  reg [NUM_W-1:0] g_upper_row;
  reg [NUM_W-1:0] g_lower_number;
  reg [NUM_W-1:0] g_upper_number;
  reg [NUM_W-1:0] g_next_lower;
  reg [NUM_W-1:0] g_next_upper;
  reg [NUM_W-1:0] g_next_number;
  reg [NW-1:0] g_lower_rows;
  reg [NW-1:0] g_upper_rows;
  reg g_first_band;
  reg g_last_band;
  reg g_odd;
  reg [3:0] credit;

  // A ring word is written three clocks after its second row is taken, and the read walk holds off
  // in the clock after that take when it reads the same bank, so the write finds the bank free.
  // The walk looks at the registered take, because the take itself comes late in the clock.
  wire w_pair_go;
  wire w_bank = src_spec_beam[0];
  wire g_bank = half_beam[g_half][0];
  reg w_pair_s1;
  reg w_bank_s1;

  wire out_pop;
  wire issue = g_valid && (credit != 4'd0) && !(w_pair_s1 && (w_bank_s1 == g_bank));
  wire band_end = issue && (g_row == g_last_row);
  wire spec_end = band_end && g_last_band;
  wire start_ready = half_full[g_spec_half] && !half_issued[g_spec_half];
  wire band_load = plan_valid && (!g_valid || (band_end && !g_last_band)) &&
      (!plan_first || (start_ready && !g_valid));

  assign plan_pop = band_load;

  wire [NW-1:0] load_lower_rows = operand_rows(plan_lower);
  wire [NW-1:0] load_upper_rows = operand_rows(plan_upper);
  wire [NUM_W-1:0] load_lower = plan_first ? {NUM_W{1'b0}} : g_next_lower;
  wire [NUM_W-1:0] load_upper = plan_first ? {NUM_W{1'b0}} : g_next_upper;
  wire [NUM_W-1:0] load_number = plan_first ? {NUM_W{1'b0}} : g_next_number;
  wire [NUM_W-1:0] load_lower_wide = {{(NUM_W - NW) {1'b0}}, load_lower_rows};
  wire [NUM_W-1:0] load_upper_wide = {{(NUM_W - NW) {1'b0}}, load_upper_rows};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_spec_half <= 1'b0;
      g_valid <= 1'b0;
      g_half <= 1'b0;
      g_odd <= 1'b0;
      credit <= OUT_CREDITS;
    end else begin
      credit <= credit - {3'd0, issue} + {3'd0, out_pop};
      if (band_load) begin
        g_valid <= 1'b1;
        g_half  <= plan_first ? g_spec_half : g_half;
        g_odd   <= plan_first ? 1'b0 : !g_odd;
      end else if (band_end) begin
        g_valid <= 1'b0;
      end
      if (spec_end) begin
        g_spec_half <= !g_spec_half;
      end
    end
  end

  // Operand positions: within the buffer, within the ring, and the running numbers of the level
  always @(posedge clk) begin
    if (band_load) begin
      g_ratio <= plan_ratio;
      g_last_row <= plan_last_row;
      g_row <= {NW{1'b0}};
      g_acc <= HALF;
      g_lower_base <= load_lower;
      g_upper_row <= load_upper;
      g_lower_number <= load_number + load_upper_wide;
      g_upper_number <= load_number;
      g_next_lower <= load_lower + load_lower_wide;
      g_next_upper <= load_upper + load_upper_wide;
      g_next_number <= load_number + load_upper_wide + load_lower_wide;
      g_lower_rows <= load_lower_rows;
      g_upper_rows <= load_upper_rows;
      g_first_band <= plan_first;
      g_last_band <= plan_last;
    end else if (issue) begin
      g_row <= g_row + 1'b1;
      g_acc <= g_acc + {{(ACC_W - QW) {1'b0}}, g_ratio};
      g_upper_row <= g_upper_row + 1'b1;
      g_upper_number <= g_upper_number + 1'b1;
    end
  end

  // Operand checks
  reg c_valid;
  reg c_half;
  reg [SPLIT_W-1:0] c_split;
  reg [NW-1:0] c_row;
  reg [NUM_W-1:0] c_lower_base;
  reg [NUM_W-1:0] c_upper_row;
  reg [NUM_W-1:0] c_lower_number;
  reg [NUM_W-1:0] c_upper_number;
  reg [NW-1:0] c_lower_rows;
  reg [NW-1:0] c_upper_rows;
  reg c_first;
  reg c_last;
  reg c_odd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      c_half <= g_half;
      c_split <= g_acc[ACC_W-1:16];
      c_row <= g_row;
      c_lower_base <= g_lower_base;
      c_upper_row <= g_upper_row;
      c_lower_number <= g_lower_number;
      c_upper_number <= g_upper_number;
      c_lower_rows <= g_lower_rows;
      c_upper_rows <= g_upper_rows;
      c_first <= g_first_band && (g_row == {NW{1'b0}});
      c_last <= g_last_band && (g_row == g_last_row);
      c_odd <= g_odd;
    end
  end

  // The lower operand is row d_l of this spectrum and the upper one row j - d_l, d_l spectra back
  wire [NUM_W-1:0] c_split_wide = {2'b00, c_split};
  wire [NUM_W-1:0] c_upper_split = {{(NUM_W - NW) {1'b0}}, c_row} - c_split_wide;
  wire c_upper_neg = c_upper_split[NUM_W-1];
  wire [NUM_W-1:0] c_lower_addr = c_lower_base + c_split_wide;
  wire [NUM_W-1:0] c_upper_addr = c_upper_row - c_split_wide;
  wire [NUM_W-1:0] c_lower_at = c_lower_number + c_split_wide;
  wire [NUM_W-1:0] c_upper_at = c_upper_number - c_split_wide;
  wire [SLOT_W-1:0] c_slot = half_index[c_half][SLOT_W-1:0] - c_split[SLOT_W-1:0];
  wire c_lower_ok = (c_split_wide < {{(NUM_W - NW) {1'b0}}, c_lower_rows}) &&
      (c_lower_addr < LOWER_LIMIT) && (c_lower_at < ROWS_LIMIT);
  wire c_upper_ok = !c_upper_neg && (c_upper_split < {{(NUM_W - NW) {1'b0}}, c_upper_rows}) &&
      (c_split <= SHIFT_MAX) && (c_upper_addr < UPPER_LIMIT) && (c_upper_at < ROWS_LIMIT);

  // RAM reads
  reg r_valid;
  reg r_half;
  reg r_lower_ok;
  reg r_upper_ok;
  reg [LOWER_ADDR_W-1:0] r_lower_addr;
  reg [PAIR_W-1:0] r_pair;
  reg r_pair_high;
  reg [SLOT_W-1:0] r_slot;
  reg r_first;
  reg r_last;
  reg r_odd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      r_lower_ok <= 1'b0;
      r_upper_ok <= 1'b0;
      merge_plan_err <= 1'b0;
    end else begin
      r_valid <= c_valid;
      r_lower_ok <= c_valid && c_lower_ok;
      r_upper_ok <= c_valid && c_upper_ok;
      merge_plan_err <= c_valid && !(c_lower_ok && c_upper_ok);
    end
  end

  always @(posedge clk) begin
    if (c_valid) begin
      r_half <= c_half;
      r_lower_addr <= c_lower_addr[LOWER_ADDR_W-1:0];
      r_pair <= c_upper_addr[PAIR_W:1];
      r_pair_high <= c_upper_addr[0];
      r_slot <= c_slot;
      r_first <= c_first;
      r_last <= c_last;
      r_odd <= c_odd;
    end
  end

  // Base of a beam's rings within its bank, a constant times the beam pair
  function [RING_ADDR_W-1:0] ring_base;
    input [BW-1:0] beam;
    reg [RING_ADDR_W-1:0] pair;
    begin
      pair = {RING_ADDR_W{1'b0}};
      pair[BW-1:0] = beam;
      ring_base = (pair >> 1) * BEAM_STEP;
    end
  endfunction

  wire [RING_ADDR_W-1:0] r_ring_offset;
  wire [BW-1:0] r_beam = half_beam[r_half];
  wire r_bank = r_beam[0];
  wire [RING_ADDR_W-1:0] r_ring_addr = ring_base(r_beam) + r_ring_offset;

  // Sum
  reg d_valid;
  reg d_half;
  reg d_lower_ok;
  reg d_upper_ok;
  reg d_bank;
  reg d_pair_high;
  reg d_first;
  reg d_last;
  reg d_odd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= r_valid;
    end
  end

  always @(posedge clk) begin
    if (r_valid) begin
      d_half <= r_half;
      d_lower_ok <= r_lower_ok;
      d_upper_ok <= r_upper_ok;
      d_bank <= r_bank;
      d_pair_high <= r_pair_high;
      d_first <= r_first;
      d_last <= r_last;
      d_odd <= r_odd;
    end
  end

  // Write side. A row is kept when its running number in the level is within the level's row
  // capacity and its place within the buffer or the ring.
  reg w_half;
  reg [NUM_W-1:0] w_number;
  reg [NUM_W-1:0] w_lower_count;
  reg [NUM_W-1:0] w_upper_count;
  reg w_even_valid;
  reg [RW-1:0] w_even_value;

  // A beam's next spectrum waits for the read side to finish the one before it unless it writes
  // the ring slot just above, because after a restart its slot can be one that the read side
  // still needs, and rows of a beam's last spectra before a restart are still sent.
  wire [SLOT_W-1:0] w_slot_step = src_spec_index[SLOT_W-1:0] - half_index[!w_half][SLOT_W-1:0];
  wire w_hold = src_row_first && half_full[!w_half] && (half_beam[!w_half] == src_spec_beam) &&
      (w_slot_step != {{(SLOT_W - 1) {1'b0}}, 1'b1});

  wire w_upper = !src_row_odd;
  assign src_row_ready = !half_full[w_half] && !w_hold;
  wire w_take = src_row_valid && src_row_ready;
  wire [NUM_W-1:0] w_number_at = src_row_first ? {NUM_W{1'b0}} : w_number;
  wire [NUM_W-1:0] w_lower_at = src_row_first ? {NUM_W{1'b0}} : w_lower_count;
  wire [NUM_W-1:0] w_upper_at = src_row_first ? {NUM_W{1'b0}} : w_upper_count;
  wire w_kept = (w_number_at < ROWS_LIMIT);
  wire w_lower_we = w_take && !w_upper && w_kept && (w_lower_at < LOWER_LIMIT);
  wire w_upper_keep = w_take && w_upper && w_kept && (w_upper_at < UPPER_LIMIT);
  wire w_pair_full = w_upper_keep && w_upper_at[0];
  wire w_pair_flush = w_take && src_row_last && w_even_valid && !src_row_first;
  assign w_pair_go = w_pair_full || w_pair_flush;
  wire [RW-1:0] w_pair_high = w_pair_full ? src_row_value : {RW{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_half <= 1'b0;
      w_number <= {NUM_W{1'b0}};
      w_lower_count <= {NUM_W{1'b0}};
      w_upper_count <= {NUM_W{1'b0}};
      w_even_valid <= 1'b0;
    end else if (w_take) begin
      w_number <= w_number_at + {{(NUM_W - 1) {1'b0}}, w_kept};
      w_lower_count <= w_lower_at + {{(NUM_W - 1) {1'b0}}, w_lower_we};
      w_upper_count <= w_upper_at + {{(NUM_W - 1) {1'b0}}, w_upper_keep};
      if (w_upper_keep) begin
        w_even_valid <= !w_upper_at[0];
      end else if (w_pair_flush || src_row_first) begin
        w_even_valid <= 1'b0;
      end
      if (src_row_last) begin
        w_half <= !w_half;
      end
    end
  end

  always @(posedge clk) begin
    if (w_upper_keep && !w_upper_at[0]) begin
      w_even_value <= src_row_value;
    end
    if (w_take && src_row_first) begin
      half_beam[w_half] <= src_spec_beam;
      half_index[w_half] <= src_spec_index;
      half_restart[w_half] <= src_spec_restart;
    end
  end

  // Ring word on its way to the bank
  reg w_pair_s2;
  reg w_pair_s3;
  reg w_bank_s2;
  reg w_bank_s3;
  reg [RING_ADDR_W-1:0] w_addr_s1;
  reg [RING_ADDR_W-1:0] w_addr_s2;
  reg [RING_ADDR_W-1:0] w_addr_s3;
  reg [2*RW-1:0] w_data_s1;
  reg [2*RW-1:0] w_data_s2;
  reg [2*RW-1:0] w_data_s3;

  wire [RING_ADDR_W-1:0] w_ring_offset;
  wire [PAIR_W-1:0] w_pair = w_pair_full ? w_upper_at[PAIR_W:1] : w_upper_count[PAIR_W:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_pair_s1 <= 1'b0;
      w_pair_s2 <= 1'b0;
      w_pair_s3 <= 1'b0;
    end else begin
      w_pair_s1 <= w_pair_go;
      w_pair_s2 <= w_pair_s1;
      w_pair_s3 <= w_pair_s2;
    end
  end

  always @(posedge clk) begin
    if (w_pair_go) begin
      w_bank_s1 <= w_bank;
      w_addr_s1 <= ring_base(src_spec_beam) + w_ring_offset;
      w_data_s1 <= {w_pair_high, w_even_value};
    end
    w_bank_s2 <= w_bank_s1;
    w_addr_s2 <= w_addr_s1;
    w_data_s2 <= w_data_s1;
    w_bank_s3 <= w_bank_s2;
    w_addr_s3 <= w_addr_s2;
    w_data_s3 <= w_data_s2;
  end

  // Pair and slot within a beam's rings
  generate
    if (RING_ADDR_W > PAIR_W + SLOT_W) begin : g_ring_pad
      assign r_ring_offset = {{(RING_ADDR_W - PAIR_W - SLOT_W) {1'b0}}, r_pair, r_slot};
      assign w_ring_offset = {
        {(RING_ADDR_W - PAIR_W - SLOT_W) {1'b0}}, w_pair, src_spec_index[SLOT_W-1:0]
      };
    end else begin : g_ring_no_pad
      assign r_ring_offset = {r_pair, r_slot};
      assign w_ring_offset = {w_pair, src_spec_index[SLOT_W-1:0]};
    end
  endgenerate

  // Output queue and the release of a half once its last row has left
  wire [OUT_W-1:0] out_rdata;
  wire [3:0] out_count;
  wire out_half = out_rdata[0];
  wire release_half = out_pop && merge_row_last;

  reg [1:0] half_full_next;
  reg [1:0] half_issued_next;

  always @(*) begin
    half_full_next   = half_full;
    half_issued_next = half_issued;
    if (w_take && src_row_last) begin
      half_full_next[w_half] = 1'b1;
    end
    if (spec_end) begin
      half_issued_next[g_half] = 1'b1;
    end
    if (release_half) begin
      half_full_next[out_half]   = 1'b0;
      half_issued_next[out_half] = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_full   <= 2'b00;
      half_issued <= 2'b00;
    end else begin
      half_full   <= half_full_next;
      half_issued <= half_issued_next;
    end
  end

  // Current-spectrum buffer halves and ring banks
  wire [  RW-1:0] lower_rdata[0:1];
  wire [2*RW-1:0] upper_rdata[0:1];

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half_ram
      wire write_here = w_lower_we && (w_half == half);
      wire read_here = r_lower_ok && (r_half == half);

      // The address is steered by the read, which comes from flops, because the take arrives
      // late through the hold test. A half is written only while it is not full and read only
      // while it is full, so the two never meet.
      mfb_fdmt_tree_ram #(
          .WIDTH (RW),
          .DEPTH (LOWER_CAP),
          .ADDR_W(LOWER_ADDR_W)
      ) u_buffer (
          .clk      (clk),
          .ram_en   (write_here || read_here),
          .ram_we   (write_here),
          .ram_addr (read_here ? r_lower_addr : w_lower_at[LOWER_ADDR_W-1:0]),
          .ram_wdata(src_row_value),
          .ram_rdata(lower_rdata[half])
      );

      wire ring_write = w_pair_s3 && (w_bank_s3 == half);
      wire ring_read = r_upper_ok && (r_bank == half);

      mfb_fdmt_tree_ram #(
          .WIDTH (2 * RW),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(RING_ADDR_W)
      ) u_ring (
          .clk      (clk),
          .ram_en   (ring_write || ring_read),
          .ram_we   (ring_write),
          .ram_addr (ring_write ? w_addr_s3 : r_ring_addr),
          .ram_wdata(w_data_s3),
          .ram_rdata(upper_rdata[half])
      );
    end
  endgenerate

  wire [2*RW-1:0] d_pair = upper_rdata[d_bank];
  wire [RW-1:0] d_lower = d_lower_ok ? lower_rdata[d_half] : {RW{1'b0}};
  wire [RW-1:0] d_upper = !d_upper_ok ? {RW{1'b0}} : d_pair_high ? d_pair[2*RW-1:RW] : d_pair[RW-1:0];

  mfb_fdmt_tree_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(3)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (d_valid),
      .fifo_wdata({d_lower + d_upper, d_first, d_last, d_odd, d_half}),
      .fifo_pop  (out_pop),
      .fifo_valid(merge_row_valid),
      .fifo_rdata(out_rdata),
      .fifo_count(out_count)
  );

  assign out_pop = merge_row_valid && merge_row_ready;
  assign {merge_row_value, merge_row_first, merge_row_last, merge_row_odd} = out_rdata[OUT_W-1:1];
  // Descriptor of the head row, registered from the half that heads the queue next clock. Halves
  // are read out in turn, so the head moves to the other half as a spectrum's last row leaves. A
  // descriptor written into that half in the same clock is passed straight through.
  reg  head_half;
  wire head_half_next = release_half ? !head_half : head_half;
  wire head_write = w_take && src_row_first && (w_half == head_half_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_half <= 1'b0;
    end else begin
      head_half <= head_half_next;
    end
  end

  always @(posedge clk) begin
    merge_spec_beam <= head_write ? src_spec_beam : half_beam[head_half_next];
    merge_spec_index <= head_write ? src_spec_index : half_index[head_half_next];
    merge_spec_restart <= head_write ? src_spec_restart : half_restart[head_half_next];
  end

  // Idle one clock ahead, for the registered idle of the tree
  wire [3:0] out_count_next = out_count + {3'd0, d_valid} - {3'd0, out_pop};
  assign merge_idle_next = (half_full_next == 2'b00) && !band_load && (band_end || !g_valid) &&
      !issue && !c_valid && !r_valid && !w_pair_go && !w_pair_s1 && !w_pair_s2 &&
      (out_count_next == 4'd0);

  // The operand tables follow the own table entry for entry
  wire unused_plan = upper_valid ^ lower_valid ^ (^operand_flags) ^ own_valid_next ^
      upper_valid_next ^ lower_valid_next;

endmodule

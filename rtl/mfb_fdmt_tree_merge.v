// One merge level of the tree: pairs of sub-bands of the level above into sub-bands twice as wide.
//
// The write side takes the rows of one spectrum a clock each. Rows of a lower sub-band go to the
// half of the current-spectrum buffer that this spectrum fills, and rows of an upper sub-band to
// the beam's delay ring at the spectrum's slot. Once a spectrum is complete, the read side walks the
// plan's output rows one a clock, with each row's split taken from a running product of its ratio,
// reads the lower operand from the buffer and the upper one from the ring at the split's shift,
// and queues their sum. The ring is banked by beam parity, and the write side waits when the read
// side holds its bank.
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
    merge_idle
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
  localparam LOWER_CAP = ROWS_IN - BANDS;
  localparam UPPER_CAP = ROWS_IN / 2;
  localparam LOWER_W = $clog2(LOWER_CAP + 1);
  localparam LOWER_ADDR_W = $clog2(LOWER_CAP);
  localparam UPPER_W = $clog2(UPPER_CAP);
  localparam SLOTS = FDMT_SHIFT_CAP[16*LEVEL+:16];
  localparam SLOT_W = $clog2(SLOTS);
  localparam BANK_BEAMS = (FDMT_BEAMS + 1) / 2;
  localparam BEAM_WORDS = UPPER_CAP * SLOTS;
  localparam BANK_DEPTH = BANK_BEAMS * BEAM_WORDS;
  localparam RING_ADDR_W = $clog2(BANK_DEPTH);
  localparam [RING_ADDR_W-1:0] BEAM_STEP = BEAM_WORDS[RING_ADDR_W-1:0];
  localparam ACC_W = NW + QW + 1;
  localparam SPLIT_W = ACC_W - 16;
  localparam DIFF_W = SPLIT_W + 1;
  localparam BASE_W = DIFF_W;
  // Operand counts of level 1 are channel row counts
  localparam CW = (LEVEL == 1) ? FDMT_PE_INIT_W : NW;
  localparam CLSB = (LEVEL == 1) ? FDMT_PE_INIT_LSB : FDMT_PE_ROWS_LSB;
  localparam [3:0] TABLE_OWN = LEVEL;
  localparam [3:0] TABLE_SOURCE = LEVEL - 1;
  localparam [CW-1:0] INIT_MAX = FDMT_INIT_MAX;
  localparam SHIFT_MAX_NUM = SLOTS - 2;
  localparam [SPLIT_W-1:0] SHIFT_MAX = SHIFT_MAX_NUM[SPLIT_W-1:0];
  localparam [BASE_W-1:0] LOWER_LIMIT = LOWER_CAP[BASE_W-1:0];
  localparam [BASE_W-1:0] UPPER_LIMIT = UPPER_CAP[BASE_W-1:0];
  localparam [LOWER_W-1:0] LOWER_ROOM = LOWER_CAP[LOWER_W-1:0];
  localparam [UPPER_W:0] UPPER_ROOM = UPPER_CAP[UPPER_W:0];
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
  output wire [BW-1:0] merge_spec_beam;
  output wire [IW-1:0] merge_spec_index;
  output wire merge_spec_restart;
  output reg [1:0] merge_plan_err;
  output wire merge_idle;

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
  wire [3:0] upper_flags;

  mfb_fdmt_tree_plan #(
      .WIDTH  (FDMT_PE_W),
      .ENTRIES(BANDS),
      .ADDR_W (BAND_W)
  ) u_plan_own (
      .clk       (clk),
      .rst_n     (rst_n),
      .plan_flush(plan_flush),
      .plan_we   (own_write),
      .plan_waddr(regs_plan_entry[BAND_W-1:0]),
      .plan_wdata(regs_plan_data),
      .plan_pop  (plan_pop),
      .plan_valid(plan_valid),
      .plan_data (plan_own),
      .plan_first(plan_first),
      .plan_last (plan_last)
  );

  mfb_fdmt_tree_plan #(
      .WIDTH  (CW),
      .ENTRIES(BANDS),
      .ADDR_W (BAND_W)
  ) u_plan_upper (
      .clk       (clk),
      .rst_n     (rst_n),
      .plan_flush(plan_flush),
      .plan_we   (source_write && !regs_plan_entry[0]),
      .plan_waddr(regs_plan_entry[BAND_W:1]),
      .plan_wdata(regs_plan_data[CLSB+:CW]),
      .plan_pop  (plan_pop),
      .plan_valid(upper_valid),
      .plan_data (plan_upper),
      .plan_first(upper_flags[0]),
      .plan_last (upper_flags[1])
  );

  mfb_fdmt_tree_plan #(
      .WIDTH  (CW),
      .ENTRIES(BANDS),
      .ADDR_W (BAND_W)
  ) u_plan_lower (
      .clk       (clk),
      .rst_n     (rst_n),
      .plan_flush(plan_flush),
      .plan_we   (source_write && regs_plan_entry[0]),
      .plan_waddr(regs_plan_entry[BAND_W:1]),
      .plan_wdata(regs_plan_data[CLSB+:CW]),
      .plan_pop  (plan_pop),
      .plan_valid(lower_valid),
      .plan_data (plan_lower),
      .plan_first(upper_flags[2]),
      .plan_last (upper_flags[3])
  );

  // Counts are clamped as the level above clamped them when it made the rows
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
  wire plan_rows_bad = (plan_rows == {NW{1'b0}});
  wire [NW-1:0] plan_last_row = plan_rows_bad ? {NW{1'b0}} : plan_rows - 1'b1;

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
  reg [BASE_W-1:0] g_base_lower;
  reg [BASE_W-1:0] g_base_upper_row;
  reg [BASE_W-1:0] g_next_lower;
  reg [BASE_W-1:0] g_next_upper;
  reg [NW-1:0] g_lower_rows;
  reg [NW-1:0] g_upper_rows;
  reg g_first_band;
  reg g_last_band;
  reg g_odd;
  reg g_band_err;
  reg [3:0] credit;

  wire out_pop;
  wire issue = g_valid && (credit != 4'd0);
  wire band_end = issue && (g_row == g_last_row);
  wire spec_end = band_end && g_last_band;
  wire start_ready = half_full[g_spec_half] && !half_issued[g_spec_half];
  wire band_load = plan_valid && (!g_valid || (band_end && !g_last_band)) &&
      (!plan_first || (start_ready && !g_valid));

  assign plan_pop = band_load;

  wire [BASE_W-1:0] load_lower = plan_first ? {BASE_W{1'b0}} : g_next_lower;
  wire [BASE_W-1:0] load_upper = plan_first ? {BASE_W{1'b0}} : g_next_upper;
  wire [NW-1:0] load_lower_rows = operand_rows(plan_lower);
  wire [NW-1:0] load_upper_rows = operand_rows(plan_upper);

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

  always @(posedge clk) begin
    if (band_load) begin
      g_ratio <= plan_ratio;
      g_last_row <= plan_last_row;
      g_row <= {NW{1'b0}};
      g_acc <= HALF;
      g_base_lower <= load_lower;
      g_base_upper_row <= load_upper;
      g_next_lower <= load_lower + {{(BASE_W - NW) {1'b0}}, load_lower_rows};
      g_next_upper <= load_upper + {{(BASE_W - NW) {1'b0}}, load_upper_rows};
      g_lower_rows <= load_lower_rows;
      g_upper_rows <= load_upper_rows;
      g_first_band <= plan_first;
      g_last_band <= plan_last;
      g_band_err <= plan_rows_bad;
    end else if (issue) begin
      g_row <= g_row + 1'b1;
      g_acc <= g_acc + {{(ACC_W - QW) {1'b0}}, g_ratio};
      g_base_upper_row <= g_base_upper_row + 1'b1;
    end
  end

  // Operand positions
  reg c_valid;
  reg c_half;
  reg [SPLIT_W-1:0] c_lower_row;
  reg [NW-1:0] c_row;
  reg [BASE_W-1:0] c_base_lower;
  reg [BASE_W-1:0] c_base_upper_row;
  reg [NW-1:0] c_lower_rows;
  reg [NW-1:0] c_upper_rows;
  reg c_first;
  reg c_last;
  reg c_odd;
  reg c_band_err;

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
      c_lower_row <= g_acc[ACC_W-1:16];
      c_row <= g_row;
      c_base_lower <= g_base_lower;
      c_base_upper_row <= g_base_upper_row;
      c_lower_rows <= g_lower_rows;
      c_upper_rows <= g_upper_rows;
      c_first <= g_first_band && (g_row == {NW{1'b0}});
      c_last <= g_last_band && (g_row == g_last_row);
      c_odd <= g_odd;
      c_band_err <= g_band_err && (g_row == {NW{1'b0}});
    end
  end

  // The upper operand sits d_l spectra back, at row j - d_l of its sub-band
  wire [DIFF_W-1:0] c_upper_row = {{(DIFF_W - NW) {1'b0}}, c_row} - {1'b0, c_lower_row};
  wire c_upper_neg = c_upper_row[DIFF_W-1];
  wire [BASE_W-1:0] c_lower_addr = c_base_lower + {1'b0, c_lower_row};
  wire [BASE_W-1:0] c_upper_addr = c_base_upper_row - {1'b0, c_lower_row};
  wire [SLOT_W-1:0] c_slot = half_index[c_half][SLOT_W-1:0] - c_lower_row[SLOT_W-1:0];
  wire c_lower_ok = ({1'b0, c_lower_row} < {{(DIFF_W - NW) {1'b0}}, c_lower_rows}) &&
      (c_lower_addr < LOWER_LIMIT);
  wire c_upper_ok = !c_upper_neg && (c_upper_row < {{(DIFF_W - NW) {1'b0}}, c_upper_rows}) &&
      (c_lower_row <= SHIFT_MAX) && (c_upper_addr < UPPER_LIMIT);

  // RAM reads
  reg r_valid;
  reg r_half;
  reg r_lower_ok;
  reg r_upper_ok;
  reg [LOWER_ADDR_W-1:0] r_lower_addr;
  reg [UPPER_W-1:0] r_upper_addr;
  reg [SLOT_W-1:0] r_slot;
  reg r_first;
  reg r_last;
  reg r_odd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      r_lower_ok <= 1'b0;
      r_upper_ok <= 1'b0;
      merge_plan_err <= 2'd0;
    end else begin
      r_valid <= c_valid;
      r_lower_ok <= c_valid && c_lower_ok;
      r_upper_ok <= c_valid && c_upper_ok;
      merge_plan_err <= {1'b0, c_valid && !c_lower_ok} + {1'b0, c_valid && !c_upper_ok} +
          {1'b0, c_valid && c_band_err};
    end
  end

  always @(posedge clk) begin
    if (c_valid) begin
      r_half <= c_half;
      r_lower_addr <= c_lower_addr[LOWER_ADDR_W-1:0];
      r_upper_addr <= c_upper_addr[UPPER_W-1:0];
      r_slot <= c_slot;
      r_first <= c_first;
      r_last <= c_last;
      r_odd <= c_odd;
    end
  end

  // Base of a beam's rings within its bank, a multiple of a constant by the beam pair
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
  wire [RING_ADDR_W-1:0] w_ring_offset;
  wire [BW-1:0] r_beam = half_beam[r_half];
  wire r_bank = r_beam[0];
  wire [RING_ADDR_W-1:0] r_ring_addr = ring_base(r_beam) + r_ring_offset;

  // Sum
  reg d_valid;
  reg d_half;
  reg d_lower_ok;
  reg d_upper_ok;
  reg d_bank;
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
      d_first <= r_first;
      d_last <= r_last;
      d_odd <= r_odd;
    end
  end

  // Write side
  reg w_half;
  reg [LOWER_W-1:0] w_lower_count;
  reg [UPPER_W:0] w_upper_count;

  wire w_bank = src_spec_beam[0];
  wire w_upper = !src_row_odd;
  wire w_blocked = w_upper && r_upper_ok && (r_bank == w_bank);
  assign src_row_ready = !half_full[w_half] && !w_blocked;
  wire w_take = src_row_valid && src_row_ready;
  wire [LOWER_W-1:0] w_lower_at = src_row_first ? {LOWER_W{1'b0}} : w_lower_count;
  wire [UPPER_W:0] w_upper_at = src_row_first ? {(UPPER_W + 1) {1'b0}} : w_upper_count;
  wire w_lower_room = (w_lower_at < LOWER_ROOM);
  wire w_upper_room = (w_upper_at < UPPER_ROOM);
  wire w_lower_we = w_take && !w_upper && w_lower_room;
  wire w_upper_we = w_take && w_upper && w_upper_room;
  wire [RING_ADDR_W-1:0] w_ring_addr = ring_base(src_spec_beam) + w_ring_offset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_half <= 1'b0;
      w_lower_count <= {LOWER_W{1'b0}};
      w_upper_count <= {(UPPER_W + 1) {1'b0}};
    end else if (w_take) begin
      w_lower_count <= w_lower_at + {{(LOWER_W - 1) {1'b0}}, w_lower_we};
      w_upper_count <= w_upper_at + {{UPPER_W{1'b0}}, w_upper_we};
      if (src_row_last) begin
        w_half <= !w_half;
      end
    end
  end

  always @(posedge clk) begin
    if (w_take && src_row_first) begin
      half_beam[w_half] <= src_spec_beam;
      half_index[w_half] <= src_spec_index;
      half_restart[w_half] <= src_spec_restart;
    end
  end

  // Row and slot within a beam's rings
  generate
    if (RING_ADDR_W > UPPER_W + SLOT_W) begin : g_ring_pad
      assign r_ring_offset = {{(RING_ADDR_W - UPPER_W - SLOT_W) {1'b0}}, r_upper_addr, r_slot};
      assign w_ring_offset = {
        {(RING_ADDR_W - UPPER_W - SLOT_W) {1'b0}},
        w_upper_at[UPPER_W-1:0],
        src_spec_index[SLOT_W-1:0]
      };
    end else begin : g_ring_no_pad
      assign r_ring_offset = {r_upper_addr, r_slot};
      assign w_ring_offset = {w_upper_at[UPPER_W-1:0], src_spec_index[SLOT_W-1:0]};
    end
  endgenerate

  // Output queue and the release of a half once its last row has left
  wire [OUT_W-1:0] out_rdata;
  wire [3:0] out_count;
  wire out_half = out_rdata[0];
  wire release_half = out_pop && merge_row_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_full   <= 2'b00;
      half_issued <= 2'b00;
    end else begin
      if (w_take && src_row_last) begin
        half_full[w_half] <= 1'b1;
      end
      if (spec_end) begin
        half_issued[g_half] <= 1'b1;
      end
      if (release_half) begin
        half_full[out_half]   <= 1'b0;
        half_issued[out_half] <= 1'b0;
      end
    end
  end

  // Current-spectrum buffer halves and ring banks
  wire [RW-1:0] lower_rdata[0:1];
  wire [RW-1:0] upper_rdata[0:1];

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half_ram
      wire write_here = w_lower_we && (w_half == half);
      wire read_here = r_lower_ok && (r_half == half);

      mfb_ram_sp #(
          .WIDTH (RW),
          .DEPTH (LOWER_CAP),
          .ADDR_W(LOWER_ADDR_W)
      ) u_buffer (
          .clk      (clk),
          .ram_en   (write_here || read_here),
          .ram_we   (write_here),
          .ram_addr (write_here ? w_lower_at[LOWER_ADDR_W-1:0] : r_lower_addr),
          .ram_wdata(src_row_value),
          .ram_rdata(lower_rdata[half])
      );

      wire ring_write = w_upper_we && (w_bank == half);
      wire ring_read = r_upper_ok && (r_bank == half);

      mfb_ram_sp #(
          .WIDTH (RW),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(RING_ADDR_W)
      ) u_ring (
          .clk      (clk),
          .ram_en   (ring_write || ring_read),
          .ram_we   (ring_write),
          .ram_addr (ring_write ? w_ring_addr : r_ring_addr),
          .ram_wdata(src_row_value),
          .ram_rdata(upper_rdata[half])
      );
    end
  endgenerate

  wire [RW-1:0] d_lower = d_lower_ok ? lower_rdata[d_half] : {RW{1'b0}};
  wire [RW-1:0] d_upper = d_upper_ok ? upper_rdata[d_bank] : {RW{1'b0}};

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
  assign merge_spec_beam = half_beam[out_half];
  assign merge_spec_index = half_index[out_half];
  assign merge_spec_restart = half_restart[out_half];

  assign merge_idle = (half_full == 2'b00) && !g_valid && !c_valid && !r_valid && !d_valid &&
      !merge_row_valid;

  // The operand tables follow the own table entry for entry
  wire unused_plan = upper_valid ^ lower_valid ^ (^upper_flags) ^ (^out_count);

endmodule

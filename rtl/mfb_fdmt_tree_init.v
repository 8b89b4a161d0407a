// Initialization rows of the tree: each channel's running sums over its last few spectra.
//
// A channel is taken from the input unit with its row count from the plan, and a channel with more
// than one row reads its history (the beam's last values of that channel) from a RAM. The next
// clock captures the history and writes it back shifted by the new value, and the channel then
// gives one row a clock. The history write blocks the next take for that clock, so the single
// port meets both accesses because such a channel takes at least two clocks.
module mfb_fdmt_tree_init (
    clk,
    rst_n,
    regs_plan_we,
    regs_plan_table,
    regs_plan_entry,
    regs_plan_data,
    in_ch_valid,
    in_ch_ready,
    in_ch_value,
    in_ch_first,
    in_ch_last,
    in_spec_beam,
    in_spec_index,
    in_spec_restart,
    init_row_valid,
    init_row_ready,
    init_row_value,
    init_row_first,
    init_row_last,
    init_row_odd,
    init_spec_beam,
    init_spec_index,
    init_spec_restart,
    init_idle_next
);

  `include "mfb_fdmt_defs.vh"

  localparam BW = FDMT_BEAM_W;
  localparam IW = FDMT_INDEX_W;
  localparam VW = FDMT_VALUE_W;
  localparam RW = FDMT_ROW_W;
  localparam CW = FDMT_CHANNEL_W;
  localparam NW = FDMT_PE_INIT_W;
  localparam HIST = FDMT_INIT_MAX - 1;
  localparam HW = HIST * VW;
  localparam HIST_DEPTH = FDMT_BEAMS * FDMT_CHANNELS;
  localparam HIST_ADDR_W = BW + CW;
  localparam [NW-1:0] INIT_MAX = FDMT_INIT_MAX;
  localparam OUT_W = RW + 3 + BW + IW + 1;
  localparam OUT_DEPTH = 4;

  input wire clk;
  input wire rst_n;

  // Plan write port
  input wire regs_plan_we;
  input wire [FDMT_TABLE_W-1:0] regs_plan_table;
  // Table 0 has one short entry per channel
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [FDMT_ENTRY_W-1:0] regs_plan_entry;
  input wire [FDMT_PE_W-1:0] regs_plan_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Channels in
  input wire in_ch_valid;
  output reg in_ch_ready;
  input wire [VW-1:0] in_ch_value;
  input wire in_ch_first;
  input wire in_ch_last;
  input wire [BW-1:0] in_spec_beam;
  input wire [IW-1:0] in_spec_index;
  input wire in_spec_restart;

  // Level-0 rows out
  output wire init_row_valid;
  input wire init_row_ready;
  output wire [RW-1:0] init_row_value;
  output wire init_row_first;
  output wire init_row_last;
  output wire init_row_odd;
  output wire [BW-1:0] init_spec_beam;
  output wire [IW-1:0] init_spec_index;
  output wire init_spec_restart;
  output wire init_idle_next;

  // Row counts, one per channel in channel order
  wire plan_write = regs_plan_we && (regs_plan_table == FDMT_TABLE_INIT);
  wire plan_valid;
  wire plan_valid_next;
  wire [NW-1:0] plan_rows;
  wire plan_first;
  wire plan_last;
  wire take;

  mfb_fdmt_tree_plan #(
      .WIDTH  (NW),
      .ENTRIES(FDMT_CHANNELS),
      .ADDR_W (CW)
  ) u_plan (
      .clk            (clk),
      .rst_n          (rst_n),
      .plan_flush     (plan_write),
      .plan_we        (plan_write),
      .plan_waddr     (regs_plan_entry[CW-1:0]),
      .plan_wdata     (regs_plan_data[FDMT_PE_INIT_LSB+:NW]),
      .plan_pop       (take),
      .plan_valid     (plan_valid),
      .plan_valid_next(plan_valid_next),
      .plan_data      (plan_rows),
      .plan_first     (plan_first),
      .plan_last      (plan_last)
  );

  // The plan port refuses counts outside 1 to FDMT_INIT_MAX, but a table never written since
  // power-up can hold any value, so the count is clamped into that range
  wire [NW-1:0] rows_used = (plan_rows == {NW{1'b0}}) ? {{(NW - 1) {1'b0}}, 1'b1} :
      (plan_rows > INIT_MAX) ? INIT_MAX : plan_rows;
  wire rows_history = (rows_used != {{(NW - 1) {1'b0}}, 1'b1});

  // Spectrum descriptor, held from the first channel
  reg [CW-1:0] channel;
  reg [BW-1:0] spec_beam;
  reg [IW-1:0] spec_index;
  reg spec_restart;

  wire [CW-1:0] take_channel = in_ch_first ? {CW{1'b0}} : channel;
  wire [BW-1:0] take_beam = in_ch_first ? in_spec_beam : spec_beam;
  wire [IW-1:0] take_index = in_ch_first ? in_spec_index : spec_index;
  wire take_restart = in_ch_first ? in_spec_restart : spec_restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel <= {CW{1'b0}};
    end else if (take) begin
      channel <= take_channel + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take && in_ch_first) begin
      spec_beam <= in_spec_beam;
      spec_index <= in_spec_index;
      spec_restart <= in_spec_restart;
    end
  end

  // Capture stage: the history arrives in its first clock
  reg c_valid;
  reg c_fresh;
  reg c_history;
  reg [NW-1:0] c_rows;
  reg [VW-1:0] c_value;
  reg [CW-1:0] c_channel;
  reg c_first;
  reg c_last;
  reg [BW-1:0] c_beam;
  reg [IW-1:0] c_index;
  reg c_restart;
  reg [HW-1:0] c_hist_q;

  // Emit stage
  reg e_valid;
  reg [NW-1:0] e_row;
  reg [NW-1:0] e_rows;
  reg [RW-1:0] e_sum[0:FDMT_INIT_MAX-1];
  reg e_first;
  reg e_last;
  reg e_odd;
  reg [BW-1:0] e_beam;
  reg [IW-1:0] e_index;
  reg e_restart;

  wire [HW-1:0] hist_rdata;
  wire [2:0] out_count;
  wire out_room = (out_count != OUT_DEPTH[2:0]);
  wire emit = e_valid && out_room;
  wire e_done = emit && (e_row == e_rows - 1'b1);
  wire c_moves = c_valid && (!e_valid || e_done);
  wire hist_write = c_valid && c_fresh && c_history;

  assign take = in_ch_valid && in_ch_ready;

  wire [HW-1:0] hist_now = c_fresh ? hist_rdata : c_hist_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
      c_fresh <= 1'b0;
    end else begin
      if (take) begin
        c_valid <= 1'b1;
      end else if (c_moves) begin
        c_valid <= 1'b0;
      end
      c_fresh <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      c_history <= rows_history;
      c_rows <= rows_used;
      c_value <= in_ch_value;
      c_channel <= take_channel;
      c_first <= in_ch_first;
      c_last <= in_ch_last;
      c_beam <= take_beam;
      c_index <= take_index;
      c_restart <= take_restart;
    end
    if (c_fresh) begin
      c_hist_q <= hist_rdata;
    end
  end

  // The history holds the newest value in its low byte
  mfb_ram_sp #(
      .WIDTH (HW),
      .DEPTH (HIST_DEPTH),
      .ADDR_W(HIST_ADDR_W)
  ) u_history (
      .clk      (clk),
      .ram_en   ((take && rows_history) || hist_write),
      .ram_we   (hist_write),
      .ram_addr (hist_write ? {c_beam, c_channel} : {take_beam, take_channel}),
      .ram_wdata({hist_now[HW-VW-1:0], c_value}),
      .ram_rdata(hist_rdata)
  );

  // Prefix sums of the value and its history
  reg [RW-1:0] prefix[0:FDMT_INIT_MAX-1];

  integer term;
  always @(*) begin
    prefix[0] = {{(RW - VW) {1'b0}}, c_value};
    for (term = 1; term < FDMT_INIT_MAX; term = term + 1) begin
      prefix[term] = prefix[term-1] + {{(RW - VW) {1'b0}}, hist_now[(term-1)*VW+:VW]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid <= 1'b0;
      e_row   <= {NW{1'b0}};
    end else begin
      if (c_moves) begin
        e_valid <= 1'b1;
        e_row   <= {NW{1'b0}};
      end else if (e_done) begin
        e_valid <= 1'b0;
      end else if (emit) begin
        e_row <= e_row + 1'b1;
      end
    end
  end

  integer row;
  always @(posedge clk) begin
    if (c_moves) begin
      for (row = 0; row < FDMT_INIT_MAX; row = row + 1) begin
        e_sum[row] <= prefix[row];
      end
      e_rows <= c_rows;
      e_first <= c_first;
      e_last <= c_last;
      e_odd <= c_channel[0];
      e_beam <= c_beam;
      e_index <= c_index;
      e_restart <= c_restart;
    end
  end

  // Output queue
  wire [OUT_W-1:0] out_rdata;
  wire out_first = e_first && (e_row == {NW{1'b0}});
  wire out_last = e_last && (e_row == e_rows - 1'b1);

  mfb_fdmt_tree_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(2)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (emit),
      .fifo_wdata({e_sum[e_row[NW-2:0]], out_first, out_last, e_odd, e_beam, e_index, e_restart}),
      .fifo_pop  (init_row_valid && init_row_ready),
      .fifo_valid(init_row_valid),
      .fifo_rdata(out_rdata),
      .fifo_count(out_count)
  );

  assign {init_row_value, init_row_first, init_row_last, init_row_odd, init_spec_beam,
          init_spec_index, init_spec_restart} = out_rdata;

  // Ready and idle are registered from the stage's next state, so that both leave the unit from a
  // flop. The ready applies the rule of the plan, capture and emit stages to their next state.
  wire out_pop = init_row_valid && init_row_ready;
  wire [2:0] out_count_next = out_count + {2'b00, emit} - {2'b00, out_pop};
  wire c_valid_next = take || (c_valid && !c_moves);
  wire e_valid_next = c_moves || (e_valid && !e_done);
  wire e_at_end = (e_row == e_rows - 1'b1);
  wire e_at_end_next = c_moves ? (c_rows == {{(NW - 1) {1'b0}}, 1'b1}) :
      (emit && !e_done) ? (e_row + 1'b1 == e_rows - 1'b1) : e_at_end;
  wire emit_next = e_valid_next && (out_count_next != OUT_DEPTH[2:0]);
  wire c_moves_next = c_valid_next && (!e_valid_next || (emit_next && e_at_end_next));
  wire hist_write_next = take && rows_history;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ch_ready <= 1'b0;
    end else begin
      in_ch_ready <= plan_valid_next && (!c_valid_next || c_moves_next) && !hist_write_next;
    end
  end

  assign init_idle_next = !c_valid_next && !e_valid_next && (out_count_next == 3'd0);

  // The plan's first and last flags only shadow the input's channel order
  wire unused_plan = plan_first ^ plan_last ^ plan_valid;

endmodule

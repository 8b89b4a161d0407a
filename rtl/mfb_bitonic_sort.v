// Folded bitonic sorter
//
// Batcher's bitonic network (Sorting and selection networks lecture slides, chapter 7) sorts
// COUNT keys (4 or 16) into descending order, element 0 being the largest. The network takes one
// compare-exchange level per clock on a single register, so a set leaves after as many clocks as
// the network has levels and the next set may enter on the clock it leaves. Each key carries a
// tag that moves with it, and equal keys are never swapped.
module mfb_bitonic_sort #(
    parameter COUNT     = 16,
    parameter KEY_WIDTH = 16,
    parameter TAG_WIDTH = 5
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   sort_in_valid,
    input  wire [COUNT*(KEY_WIDTH+TAG_WIDTH)-1:0] sort_in_data,
    output wire                                   sort_out_valid,
    output wire [COUNT*(KEY_WIDTH+TAG_WIDTH)-1:0] sort_out_data
);

  localparam LOG_COUNT = $clog2(COUNT);
  localparam STAGES = LOG_COUNT * (LOG_COUNT + 1) / 2;
  localparam PAIRS = COUNT / 2;
  localparam ELEM_WIDTH = KEY_WIDTH + TAG_WIDTH;
  localparam SET_WIDTH = COUNT * ELEM_WIDTH;

  // Bit s is set while the set in sort_work has passed level s
  reg  [          STAGES-1:0] sort_valid_pipe;
  reg  [       SET_WIDTH-1:0] sort_work;

  // Level 0 works on the input, level s on the set that passed level s-1
  wire [          STAGES-1:0] level_active = {sort_valid_pipe[STAGES-2:0], sort_in_valid};
  wire [       SET_WIDTH-1:0] level_in = sort_in_valid ? sort_in_data : sort_work;
  wire [       SET_WIDTH-1:0] level_out;

  // Span and direction of every level
  wire [STAGES*LOG_COUNT-1:0] span_table;
  wire [    STAGES*PAIRS-1:0] descending_table;

  genvar run_log;
  genvar step;
  genvar pair;
  generate
    for (run_log = 1; run_log <= LOG_COUNT; run_log = run_log + 1) begin : g_run
      for (step = 0; step < run_log; step = step + 1) begin : g_level
        localparam STAGE = (run_log - 1) * run_log / 2 + step;
        localparam SPAN_LOG = run_log - 1 - step;
        localparam [LOG_COUNT-1:0] SPAN_SELECT = 1 << SPAN_LOG;

        assign span_table[STAGE*LOG_COUNT+:LOG_COUNT] = {LOG_COUNT{level_active[STAGE]}} & SPAN_SELECT;

        // Runs whose bit RUN is clear end up descending, the others ascending
        for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
          localparam LOW = ((pair >> SPAN_LOG) << (SPAN_LOG + 1)) | (pair & ((1 << SPAN_LOG) - 1));
          localparam RUN = 1 << run_log;

          assign descending_table[STAGE*PAIRS+pair] = level_active[STAGE] && ((LOW & RUN) == 0);
        end
      end
    end
  endgenerate

  reg     [LOG_COUNT-1:0] level_span;
  reg     [    PAIRS-1:0] level_descending;
  integer                 stage;

  always @(*) begin
    level_span = {LOG_COUNT{1'b0}};
    level_descending = {PAIRS{1'b0}};
    for (stage = 0; stage < STAGES; stage = stage + 1) begin
      level_span = level_span | span_table[stage*LOG_COUNT+:LOG_COUNT];
      level_descending = level_descending | descending_table[stage*PAIRS+:PAIRS];
    end
  end

  mfb_bitonic_level #(
      .COUNT    (COUNT),
      .KEY_WIDTH(KEY_WIDTH),
      .TAG_WIDTH(TAG_WIDTH)
  ) u_level (
      .level_span      (level_span),
      .level_descending(level_descending),
      .level_in        (level_in),
      .level_out       (level_out)
  );

  always @(posedge clk) begin
    if (|level_active) begin
      sort_work <= level_out;
    end
  end

  // Valid pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_valid_pipe <= {STAGES{1'b0}};
    end else begin
      sort_valid_pipe <= {sort_valid_pipe[STAGES-2:0], sort_in_valid};
    end
  end

  assign sort_out_valid = sort_valid_pipe[STAGES-1];
  assign sort_out_data  = sort_work;

endmodule

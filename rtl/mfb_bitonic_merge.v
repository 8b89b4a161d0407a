// Folded bitonic merger keeping the top half
//
// Takes two descending lists of COUNT keys and returns the COUNT largest of both, descending.
// The first level compares element i of one list with element COUNT-1-i of the other and keeps
// the larger, which leaves a bitonic sequence holding the top COUNT, and log2(COUNT) half-cleaner
// levels then sort it (Sorting and selection networks lecture slides, chapter 7). The half-cleaners
// take one level per clock on a single register, so the next pair of lists may enter on the
// clock the result leaves.
module mfb_bitonic_merge #(
    parameter COUNT     = 16,
    parameter KEY_WIDTH = 16,
    parameter TAG_WIDTH = 5
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   merge_in_valid,
    input  wire [COUNT*(KEY_WIDTH+TAG_WIDTH)-1:0] merge_in_kept,
    input  wire [COUNT*(KEY_WIDTH+TAG_WIDTH)-1:0] merge_in_new,
    output wire                                   merge_out_valid,
    output wire [COUNT*(KEY_WIDTH+TAG_WIDTH)-1:0] merge_out_data
);

  localparam LOG_COUNT = $clog2(COUNT);
  localparam STAGES = LOG_COUNT + 1;
  localparam PAIRS = COUNT / 2;
  localparam ELEM_WIDTH = KEY_WIDTH + TAG_WIDTH;
  localparam SET_WIDTH = COUNT * ELEM_WIDTH;

  // Bit s is set while the set in merge_work has passed level s
  reg  [   STAGES-1:0] merge_valid_pipe;
  reg  [SET_WIDTH-1:0] merge_work;
  wire [SET_WIDTH-1:0] merge_top;
  wire [SET_WIDTH-1:0] level_out;

  genvar elem;
  genvar step;
  generate
    // Top half of both lists
    for (elem = 0; elem < COUNT; elem = elem + 1) begin : g_top
      wire [ELEM_WIDTH-1:0] kept = merge_in_kept[elem*ELEM_WIDTH+:ELEM_WIDTH];
      wire [ELEM_WIDTH-1:0] fresh = merge_in_new[(COUNT-1-elem)*ELEM_WIDTH+:ELEM_WIDTH];
      wire [ KEY_WIDTH-1:0] kept_key = kept[ELEM_WIDTH-1-:KEY_WIDTH];
      wire [ KEY_WIDTH-1:0] fresh_key = fresh[ELEM_WIDTH-1-:KEY_WIDTH];

      assign merge_top[elem*ELEM_WIDTH+:ELEM_WIDTH] = (kept_key < fresh_key) ? fresh : kept;
    end
  endgenerate

  // Half-cleaner s + 1 pairs elements COUNT >> (s + 1) apart
  wire [LOG_COUNT-1:0] level_span;

  generate
    for (step = 0; step < LOG_COUNT; step = step + 1) begin : g_span
      assign level_span[LOG_COUNT-1-step] = merge_valid_pipe[step];
    end
  endgenerate

  mfb_bitonic_level #(
      .COUNT    (COUNT),
      .KEY_WIDTH(KEY_WIDTH),
      .TAG_WIDTH(TAG_WIDTH)
  ) u_level (
      .level_span      (level_span),
      .level_descending({PAIRS{1'b1}}),
      .level_in        (merge_work),
      .level_out       (level_out)
  );

  always @(posedge clk) begin
    if (merge_in_valid) begin
      merge_work <= merge_top;
    end else if (|merge_valid_pipe[STAGES-2:0]) begin
      merge_work <= level_out;
    end
  end

  // Valid pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_pipe <= {STAGES{1'b0}};
    end else begin
      merge_valid_pipe <= {merge_valid_pipe[STAGES-2:0], merge_in_valid};
    end
  end

  assign merge_out_valid = merge_valid_pipe[STAGES-1];
  assign merge_out_data  = merge_work;

endmodule

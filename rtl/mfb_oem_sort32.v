// Pipelined 32-input odd-even merge sorter
//
// Batcher's odd-even merge network (Sorting and selection networks lecture slides, chapter 7)
// sorts 32 keys into ascending order, element 0 being the smallest. Every compare-exchange
// level is one pipeline stage, so a new set is taken every clock and leaves 15 clocks later.
// Each key carries a tag that moves with it, and equal keys are never swapped.
module mfb_oem_sort32 #(
    parameter KEY_WIDTH  = 16,
    parameter TAG_WIDTH  = 5,
    parameter KEY_SIGNED = 0
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                sort_in_valid,
    input  wire [32*(KEY_WIDTH+TAG_WIDTH)-1:0] sort_in_data,
    output wire                                sort_out_valid,
    output wire [32*(KEY_WIDTH+TAG_WIDTH)-1:0] sort_out_data
);

  localparam COUNT = 32;
  localparam LOG_COUNT = 5;
  localparam STAGES = LOG_COUNT * (LOG_COUNT + 1) / 2;
  localparam ELEM_WIDTH = KEY_WIDTH + TAG_WIDTH;
  localparam SET_WIDTH = COUNT * ELEM_WIDTH;
  localparam [KEY_WIDTH-1:0] SIGN_FLIP = KEY_SIGNED ? {1'b1, {(KEY_WIDTH - 1) {1'b0}}} : 0;

  // Stage 0 is the input, stage s the register after level s
  wire [(STAGES+1)*SET_WIDTH-1:0] sort_pipe;
  reg  [              STAGES-1:0] sort_valid_pipe;

  assign sort_pipe[0+:SET_WIDTH] = sort_in_data;

  genvar merge_log;
  genvar step;
  genvar elem;
  generate
    for (merge_log = 0; merge_log < LOG_COUNT; merge_log = merge_log + 1) begin : g_merge
      for (step = 0; step <= merge_log; step = step + 1) begin : g_level
        localparam STAGE = merge_log * (merge_log + 1) / 2 + step;
        localparam BLOCK = 1 << merge_log;
        localparam SPAN = 1 << (merge_log - step);
        localparam OFFSET = (SPAN < BLOCK) ? SPAN : 0;

        wire [SET_WIDTH-1:0] level_in = sort_pipe[STAGE*SET_WIDTH+:SET_WIDTH];
        wire [SET_WIDTH-1:0] level_out;
        wire [    COUNT-1:0] level_swap;
        reg  [SET_WIDTH-1:0] level_q;

        for (elem = 0; elem < COUNT; elem = elem + 1) begin : g_elem
          // Pair (elem, elem + SPAN) when both lie in one merge of width 2 * BLOCK
          localparam LOWER = (elem >= OFFSET) && (((elem - OFFSET) % (2 * SPAN)) < SPAN) &&
              (elem + SPAN < COUNT) && ((elem / (2 * BLOCK)) == ((elem + SPAN) / (2 * BLOCK)));
          localparam UPPER = (elem >= OFFSET + SPAN) &&
              (((elem - SPAN - OFFSET) % (2 * SPAN)) < SPAN) &&
              (((elem - SPAN) / (2 * BLOCK)) == (elem / (2 * BLOCK)));

          wire [ELEM_WIDTH-1:0] own = level_in[elem*ELEM_WIDTH+:ELEM_WIDTH];

          if (LOWER) begin : g_lower
            wire [ELEM_WIDTH-1:0] partner = level_in[(elem+SPAN)*ELEM_WIDTH+:ELEM_WIDTH];
            wire [ KEY_WIDTH-1:0] own_key = own[ELEM_WIDTH-1-:KEY_WIDTH] ^ SIGN_FLIP;
            wire [ KEY_WIDTH-1:0] partner_key = partner[ELEM_WIDTH-1-:KEY_WIDTH] ^ SIGN_FLIP;

            assign level_swap[elem] = own_key > partner_key;
            assign level_out[elem*ELEM_WIDTH+:ELEM_WIDTH] = level_swap[elem] ? partner : own;
          end else if (UPPER) begin : g_upper
            wire [ELEM_WIDTH-1:0] partner = level_in[(elem-SPAN)*ELEM_WIDTH+:ELEM_WIDTH];

            assign level_swap[elem] = 1'b0;
            assign level_out[elem*ELEM_WIDTH+:ELEM_WIDTH] = level_swap[elem-SPAN] ? partner : own;
          end else begin : g_pass
            assign level_swap[elem] = 1'b0;
            assign level_out[elem*ELEM_WIDTH+:ELEM_WIDTH] = own;
          end
        end

        always @(posedge clk) begin
          level_q <= level_out;
        end

        assign sort_pipe[(STAGE+1)*SET_WIDTH+:SET_WIDTH] = level_q;
      end
    end
  endgenerate

  // Valid pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_valid_pipe <= {STAGES{1'b0}};
    end else begin
      sort_valid_pipe <= {sort_valid_pipe[STAGES-2:0], sort_in_valid};
    end
  end

  assign sort_out_valid = sort_valid_pipe[STAGES-1];
  assign sort_out_data  = sort_pipe[STAGES*SET_WIDTH+:SET_WIDTH];

endmodule

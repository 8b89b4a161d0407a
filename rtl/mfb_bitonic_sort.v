// Pipelined bitonic sorter
//
// Batcher's bitonic network (Sorting and selection networks lecture slides, chapter 7) sorts
// COUNT keys (4 or 16) into descending order, element 0 being the largest. Each compare-exchange
// level is one pipeline stage, so a set is taken every clock. Each key carries a tag that moves
// with it, and equal keys are never swapped.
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
  localparam ELEM_WIDTH = KEY_WIDTH + TAG_WIDTH;
  localparam SET_WIDTH = COUNT * ELEM_WIDTH;

  // Stage 0 is the input, stage s the register after level s
  wire [(STAGES+1)*SET_WIDTH-1:0] sort_pipe;
  reg  [              STAGES-1:0] sort_valid_pipe;

  assign sort_pipe[0+:SET_WIDTH] = sort_in_data;

  genvar run_log;
  genvar step;
  genvar elem;
  generate
    for (run_log = 1; run_log <= LOG_COUNT; run_log = run_log + 1) begin : g_run
      for (step = 0; step < run_log; step = step + 1) begin : g_level
        localparam STAGE = (run_log - 1) * run_log / 2 + step;
        localparam RUN = 1 << run_log;
        localparam SPAN = 1 << (run_log - 1 - step);

        wire [SET_WIDTH-1:0] level_in = sort_pipe[STAGE*SET_WIDTH+:SET_WIDTH];
        wire [SET_WIDTH-1:0] level_out;
        wire [    COUNT-1:0] level_swap;
        reg  [SET_WIDTH-1:0] level_q;

        for (elem = 0; elem < COUNT; elem = elem + 1) begin : g_elem
          // Runs with bit RUN clear end up descending, the others ascending
          localparam LOWER = (elem & SPAN) == 0;
          localparam DESCENDING = (elem & RUN) == 0;

          wire [ELEM_WIDTH-1:0] own = level_in[elem*ELEM_WIDTH+:ELEM_WIDTH];

          if (LOWER) begin : g_lower
            wire [ELEM_WIDTH-1:0] partner = level_in[(elem+SPAN)*ELEM_WIDTH+:ELEM_WIDTH];
            wire [ KEY_WIDTH-1:0] own_key = own[ELEM_WIDTH-1-:KEY_WIDTH];
            wire [ KEY_WIDTH-1:0] partner_key = partner[ELEM_WIDTH-1-:KEY_WIDTH];

            if (DESCENDING) begin : g_descending
              assign level_swap[elem] = own_key < partner_key;
            end else begin : g_ascending
              assign level_swap[elem] = own_key > partner_key;
            end

            assign level_out[elem*ELEM_WIDTH+:ELEM_WIDTH] = level_swap[elem] ? partner : own;
          end else begin : g_upper
            wire [ELEM_WIDTH-1:0] partner = level_in[(elem-SPAN)*ELEM_WIDTH+:ELEM_WIDTH];

            assign level_swap[elem] = 1'b0;
            assign level_out[elem*ELEM_WIDTH+:ELEM_WIDTH] = level_swap[elem-SPAN] ? partner : own;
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

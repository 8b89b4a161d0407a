// Pipelined bitonic merger keeping the top half
//
// Takes two descending lists of COUNT keys and returns the COUNT largest of both, descending.
// The first stage compares element i of one list with element COUNT-1-i of the other and keeps
// the larger, which leaves a bitonic sequence holding the top COUNT, and log2(COUNT) half-cleaner
// levels then sort it (Sorting and selection networks lecture slides, chapter 7).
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
  localparam ELEM_WIDTH = KEY_WIDTH + TAG_WIDTH;
  localparam SET_WIDTH = COUNT * ELEM_WIDTH;

  // Slice s holds the register after level s
  wire [STAGES*SET_WIDTH-1:0] merge_pipe;
  reg  [          STAGES-1:0] merge_valid_pipe;
  reg  [       SET_WIDTH-1:0] merge_top_s1;

  genvar step;
  genvar elem;
  generate
    // Top half of both lists
    for (elem = 0; elem < COUNT; elem = elem + 1) begin : g_top
      wire [ELEM_WIDTH-1:0] kept = merge_in_kept[elem*ELEM_WIDTH+:ELEM_WIDTH];
      wire [ELEM_WIDTH-1:0] fresh = merge_in_new[(COUNT-1-elem)*ELEM_WIDTH+:ELEM_WIDTH];
      wire [ KEY_WIDTH-1:0] kept_key = kept[ELEM_WIDTH-1-:KEY_WIDTH];
      wire [ KEY_WIDTH-1:0] fresh_key = fresh[ELEM_WIDTH-1-:KEY_WIDTH];

      always @(posedge clk) begin
        merge_top_s1[elem*ELEM_WIDTH+:ELEM_WIDTH] <= (kept_key < fresh_key) ? fresh : kept;
      end
    end

    assign merge_pipe[0+:SET_WIDTH] = merge_top_s1;

    // Half-cleaners
    for (step = 0; step < LOG_COUNT; step = step + 1) begin : g_level
      localparam SPAN = COUNT >> (step + 1);

      wire [SET_WIDTH-1:0] level_in = merge_pipe[step*SET_WIDTH+:SET_WIDTH];
      wire [SET_WIDTH-1:0] level_out;
      wire [    COUNT-1:0] level_swap;
      reg  [SET_WIDTH-1:0] level_q;

      for (elem = 0; elem < COUNT; elem = elem + 1) begin : g_elem
        wire [ELEM_WIDTH-1:0] own = level_in[elem*ELEM_WIDTH+:ELEM_WIDTH];

        if ((elem & SPAN) == 0) begin : g_lower
          wire [ELEM_WIDTH-1:0] partner = level_in[(elem+SPAN)*ELEM_WIDTH+:ELEM_WIDTH];
          wire [ KEY_WIDTH-1:0] own_key = own[ELEM_WIDTH-1-:KEY_WIDTH];
          wire [ KEY_WIDTH-1:0] partner_key = partner[ELEM_WIDTH-1-:KEY_WIDTH];

          assign level_swap[elem] = own_key < partner_key;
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

      assign merge_pipe[(step+1)*SET_WIDTH+:SET_WIDTH] = level_q;
    end
  endgenerate

  // Valid pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_pipe <= {STAGES{1'b0}};
    end else begin
      merge_valid_pipe <= {merge_valid_pipe[STAGES-2:0], merge_in_valid};
    end
  end

  assign merge_out_valid = merge_valid_pipe[STAGES-1];
  assign merge_out_data  = merge_pipe[(STAGES-1)*SET_WIDTH+:SET_WIDTH];

endmodule

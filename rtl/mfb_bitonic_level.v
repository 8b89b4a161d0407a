// One compare-exchange level of a folded bitonic network
//
// The level pairs every element with the one a span away, the span picked each clock by a one-hot
// select, and puts the larger key first in every pair marked descending (the smaller key in the
// others). The sorter and the merger step through their levels with it, so a network builds
// COUNT/2 comparators once instead of once per level. Equal keys are never swapped.
module mfb_bitonic_level #(
    parameter COUNT     = 16,
    parameter KEY_WIDTH = 16,
    parameter TAG_WIDTH = 5
) (
    input  wire [              $clog2(COUNT)-1:0] level_span,
    input  wire [                    COUNT/2-1:0] level_descending,
    input  wire [COUNT*(KEY_WIDTH+TAG_WIDTH)-1:0] level_in,
    output wire [COUNT*(KEY_WIDTH+TAG_WIDTH)-1:0] level_out
);

  localparam LOG_COUNT = $clog2(COUNT);
  localparam PAIRS = COUNT / 2;
  localparam ELEM_WIDTH = KEY_WIDTH + TAG_WIDTH;

  wire [PAIRS-1:0] pair_swap;

  genvar pair;
  genvar elem;
  genvar span_log;
  generate
    // Comparators, fed by the pair that the span names
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      wire    [LOG_COUNT*KEY_WIDTH-1:0] low_keys;
      wire    [LOG_COUNT*KEY_WIDTH-1:0] high_keys;
      reg     [          KEY_WIDTH-1:0] low_key;
      reg     [          KEY_WIDTH-1:0] high_key;
      integer                           span_index;

      for (span_log = 0; span_log < LOG_COUNT; span_log = span_log + 1) begin : g_span
        localparam LOW = ((pair >> span_log) << (span_log + 1)) | (pair & ((1 << span_log) - 1));
        localparam HIGH = LOW + (1 << span_log);

        assign low_keys[span_log*KEY_WIDTH+:KEY_WIDTH] =
            level_in[LOW*ELEM_WIDTH+TAG_WIDTH+:KEY_WIDTH];
        assign high_keys[span_log*KEY_WIDTH+:KEY_WIDTH] =
            level_in[HIGH*ELEM_WIDTH+TAG_WIDTH+:KEY_WIDTH];
      end

      always @(*) begin
        low_key  = {KEY_WIDTH{1'b0}};
        high_key = {KEY_WIDTH{1'b0}};
        for (span_index = 0; span_index < LOG_COUNT; span_index = span_index + 1) begin
          low_key = low_key |
              ({KEY_WIDTH{level_span[span_index]}} & low_keys[span_index*KEY_WIDTH+:KEY_WIDTH]);
          high_key = high_key |
              ({KEY_WIDTH{level_span[span_index]}} & high_keys[span_index*KEY_WIDTH+:KEY_WIDTH]);
        end
      end

      assign pair_swap[pair] = level_descending[pair] ? (low_key < high_key) : (low_key > high_key);
    end

    // Each element takes its partner where its pair swaps, and keeps its own value otherwise
    for (elem = 0; elem < COUNT; elem = elem + 1) begin : g_elem
      wire    [LOG_COUNT*ELEM_WIDTH-1:0] partners;
      wire    [           LOG_COUNT-1:0] take_partner;
      wire    [          ELEM_WIDTH-1:0] own = level_in[elem*ELEM_WIDTH+:ELEM_WIDTH];
      reg     [          ELEM_WIDTH-1:0] value;
      integer                            span_index;

      for (span_log = 0; span_log < LOG_COUNT; span_log = span_log + 1) begin : g_span
        localparam PARTNER = elem ^ (1 << span_log);
        localparam PAIR = ((elem >> (span_log + 1)) << span_log) | (elem & ((1 << span_log) - 1));

        assign partners[span_log*ELEM_WIDTH+:ELEM_WIDTH] = level_in[PARTNER*ELEM_WIDTH+:ELEM_WIDTH];
        assign take_partner[span_log] = level_span[span_log] && pair_swap[PAIR];
      end

      always @(*) begin
        value = {ELEM_WIDTH{~|take_partner}} & own;
        for (span_index = 0; span_index < LOG_COUNT; span_index = span_index + 1) begin
          value = value | ({ELEM_WIDTH{take_partner[span_index]}} &
                           partners[span_index*ELEM_WIDTH+:ELEM_WIDTH]);
        end
      end

      assign level_out[elem*ELEM_WIDTH+:ELEM_WIDTH] = value;
    end
  endgenerate

endmodule

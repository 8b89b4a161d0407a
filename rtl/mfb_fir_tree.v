// Pipelined adder tree, one adder level per stage
module mfb_fir_tree #(
    parameter COUNT = 32,
    parameter IN_W  = 29,
    parameter OUT_W = 34
) (
    input  wire                  clk,
    input  wire [COUNT*IN_W-1:0] tree_in,
    output wire [     OUT_W-1:0] tree_sum
);

  localparam DEPTH = $clog2(COUNT);
  localparam NODES = 2 * COUNT - 1;

  // Level l starts at node 2 * COUNT - 2 * (COUNT >> l), level 0 being the inputs
  wire [NODES*OUT_W-1:0] tree_node;

  genvar level;
  genvar node;
  generate
    for (node = 0; node < COUNT; node = node + 1) begin : g_leaf
      wire [IN_W-1:0] leaf = tree_in[node*IN_W+:IN_W];
      assign tree_node[node*OUT_W+:OUT_W] = {{(OUT_W - IN_W) {leaf[IN_W-1]}}, leaf};
    end

    for (level = 1; level <= DEPTH; level = level + 1) begin : g_level
      localparam BELOW = 2 * COUNT - 2 * (COUNT >> (level - 1));
      localparam HERE = 2 * COUNT - 2 * (COUNT >> level);

      for (node = 0; node < (COUNT >> level); node = node + 1) begin : g_node
        reg [OUT_W-1:0] sum_q;

        always @(posedge clk) begin
          sum_q <= tree_node[(BELOW+2*node)*OUT_W+:OUT_W] + tree_node[(BELOW+2*node+1)*OUT_W+:OUT_W];
        end

        assign tree_node[(HERE+node)*OUT_W+:OUT_W] = sum_q;
      end
    end
  endgenerate

  assign tree_sum = tree_node[(NODES-1)*OUT_W+:OUT_W];

endmodule

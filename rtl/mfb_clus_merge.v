// Merge reduction of the cluster table
//
// Combines every entry selected by the mask into one, for a candidate that linked several
// clusters. The entries come in already aligned to the candidate's trial, and a binary tree of
// unions reduces the 64 of them with one tree level per pipeline stage. The table holds still
// while the tree runs, so the result is valid MERGE_LAT clocks after the inputs settle.
module mfb_clus_merge (
    clk,
    merge_mask,
    merge_aligned,
    merge_out_valid,
    merge_out_entry
);

  `include "mfb_defs.vh"
  `include "mfb_clus_entry.vh"

  input wire clk;
  input wire [MFB_OPEN-1:0] merge_mask;
  input wire [MFB_OPEN*MFB_ENTRY_W-1:0] merge_aligned;
  output wire merge_out_valid;
  output wire [MFB_ENTRY_W-1:0] merge_out_entry;

  localparam W = MFB_ENTRY_W;
  localparam LEVELS = MFB_OPEN_W;

  // Leaves are nodes 0 to 63, and level l starts at node 2 * MFB_OPEN - (2 * MFB_OPEN >> l)
  localparam NODES = 2 * MFB_OPEN - 1;

  wire [  NODES-1:0] node_valid;
  wire [NODES*W-1:0] node_entry;

  genvar level;
  genvar node;
  generate
    // leaves
    for (node = 0; node < MFB_OPEN; node = node + 1) begin : g_leaf
      assign node_entry[node*W+:W] = merge_aligned[node*W+:W];
      assign node_valid[node] = merge_mask[node];
    end

    // registered union levels
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam WIDTH = MFB_OPEN >> level;
      localparam IN_BASE = 2 * MFB_OPEN - (2 * MFB_OPEN >> (level - 1));
      localparam OUT_BASE = 2 * MFB_OPEN - (2 * MFB_OPEN >> level);

      for (node = 0; node < WIDTH; node = node + 1) begin : g_node
        wire union_valid;
        wire [W-1:0] union_entry;
        reg node_valid_q;
        reg [W-1:0] node_entry_q;

        mfb_clus_union u_union (
            .union_a_valid(node_valid[IN_BASE+2*node]),
            .union_a_entry(node_entry[(IN_BASE+2*node)*W+:W]),
            .union_b_valid(node_valid[IN_BASE+2*node+1]),
            .union_b_entry(node_entry[(IN_BASE+2*node+1)*W+:W]),
            .union_y_valid(union_valid),
            .union_y_entry(union_entry)
        );

        // No reset, because the table times the result with its own hold counter
        always @(posedge clk) begin
          node_valid_q <= union_valid;
          node_entry_q <= union_entry;
        end

        assign node_valid[OUT_BASE+node] = node_valid_q;
        assign node_entry[(OUT_BASE+node)*W+:W] = node_entry_q;
      end
    end
  endgenerate

  assign merge_out_valid = node_valid[NODES-1];
  assign merge_out_entry = node_entry[(NODES-1)*W+:W];

endmodule

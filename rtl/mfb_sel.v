// Template selector: pipelined argmax over the template outputs, ties to the lower index
module mfb_sel (
    clk,
    rst_n,
    fir_slot_valid,
    fir_slot_level,
    fir_slot_pos,
    fir_slot_first,
    fir_slot_last,
    fir_slot_bank,
    fir_slot_desc,
    fir_slot_short,
    fir_slot_y,
    fir_slot_gd,
    fir_slot_sat,
    sel_slot_valid,
    sel_slot_level,
    sel_slot_pos,
    sel_slot_first,
    sel_slot_last,
    sel_slot_bank,
    sel_slot_desc,
    sel_slot_short,
    sel_slot_y,
    sel_slot_gd,
    sel_slot_sat,
    sel_slot_best,
    sel_slot_best_k
);

  `include "mfb_defs.vh"

  input wire clk;
  input wire rst_n;

  // slots in
  input wire fir_slot_valid;
  input wire [MFB_LEVEL_W-1:0] fir_slot_level;
  input wire [MFB_POS_W-1:0] fir_slot_pos;
  input wire fir_slot_first;
  input wire fir_slot_last;
  input wire fir_slot_bank;
  input wire [MFB_DESC_W-1:0] fir_slot_desc;
  input wire fir_slot_short;
  input wire [MFB_Y_W-1:0] fir_slot_y;
  input wire [MFB_GDV_W-1:0] fir_slot_gd;
  input wire fir_slot_sat;

  // slots out
  output wire sel_slot_valid;
  output wire [MFB_LEVEL_W-1:0] sel_slot_level;
  output wire [MFB_POS_W-1:0] sel_slot_pos;
  output wire sel_slot_first;
  output wire sel_slot_last;
  output wire sel_slot_bank;
  output wire [MFB_DESC_W-1:0] sel_slot_desc;
  output wire sel_slot_short;
  output wire [MFB_Y_W-1:0] sel_slot_y;
  output wire [MFB_GDV_W-1:0] sel_slot_gd;
  output wire sel_slot_sat;
  output wire [MFB_SNR_W-1:0] sel_slot_best;
  output wire [MFB_TMPL_W-1:0] sel_slot_best_k;

  localparam DEPTH = $clog2(MFB_TEMPLATES);
  localparam CAND_W = MFB_SNR_W + MFB_TMPL_W;
  localparam NODES = 2 * MFB_TEMPLATES - 1;

  // Side band: valid, first, last, bank, short, level, pos
  localparam SIDE_W = 5 + MFB_LEVEL_W + MFB_POS_W;
  localparam SIDE_VALID = SIDE_W - 1;
  localparam SIDE_FIRST = SIDE_W - 2;
  localparam SIDE_LAST = SIDE_W - 3;
  localparam SIDE_BANK = SIDE_W - 4;
  localparam SIDE_SHORT = SIDE_W - 5;

  // Descriptor of the series in flight
  reg [MFB_DESC_W-1:0] sel_desc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_desc_q <= {MFB_DESC_W{1'b0}};
    end else if (fir_slot_valid && fir_slot_first) begin
      sel_desc_q <= fir_slot_desc;
    end
  end

  // Side band, outputs and group delays follow the compare levels
  reg [DEPTH*SIDE_W-1:0] sel_side_pipe;
  reg [DEPTH*MFB_Y_W-1:0] sel_y_pipe;
  reg [DEPTH*MFB_GDV_W-1:0] sel_gd_pipe;
  reg [DEPTH-1:0] sel_sat_pipe;
  wire [SIDE_W-1:0] slot_side = {
    fir_slot_valid,
    fir_slot_first,
    fir_slot_last,
    fir_slot_bank,
    fir_slot_short,
    fir_slot_level,
    fir_slot_pos
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_side_pipe <= {(DEPTH * SIDE_W) {1'b0}};
    end else begin
      sel_side_pipe <= {sel_side_pipe[(DEPTH-1)*SIDE_W-1:0], slot_side};
    end
  end

  always @(posedge clk) begin
    sel_y_pipe   <= {sel_y_pipe[(DEPTH-1)*MFB_Y_W-1:0], fir_slot_y};
    sel_gd_pipe  <= {sel_gd_pipe[(DEPTH-1)*MFB_GDV_W-1:0], fir_slot_gd};
    sel_sat_pipe <= {sel_sat_pipe[DEPTH-2:0], fir_slot_sat};
  end

  // Compare tree, node n of level l at 2 * T - 2 * (T >> l) + n, each holding {value, index}
  wire [NODES*CAND_W-1:0] sel_node;

  genvar level;
  genvar node;
  generate
    for (node = 0; node < MFB_TEMPLATES; node = node + 1) begin : g_leaf
      wire [MFB_TMPL_W-1:0] leaf_index = node;
      assign sel_node[node*CAND_W+:CAND_W] = {fir_slot_y[node*MFB_SNR_W+:MFB_SNR_W], leaf_index};
    end

    for (level = 1; level <= DEPTH; level = level + 1) begin : g_level
      localparam BELOW = 2 * MFB_TEMPLATES - 2 * (MFB_TEMPLATES >> (level - 1));
      localparam HERE = 2 * MFB_TEMPLATES - 2 * (MFB_TEMPLATES >> level);

      for (node = 0; node < (MFB_TEMPLATES >> level); node = node + 1) begin : g_node
        wire [CAND_W-1:0] lower = sel_node[(BELOW+2*node)*CAND_W+:CAND_W];
        wire [CAND_W-1:0] upper = sel_node[(BELOW+2*node+1)*CAND_W+:CAND_W];
        wire signed [MFB_SNR_W-1:0] lower_value = lower[MFB_TMPL_W+:MFB_SNR_W];
        wire signed [MFB_SNR_W-1:0] upper_value = upper[MFB_TMPL_W+:MFB_SNR_W];
        reg [CAND_W-1:0] best_q;

        // The higher index wins only when strictly greater
        always @(posedge clk) begin
          best_q <= (upper_value > lower_value) ? upper : lower;
        end

        assign sel_node[(HERE+node)*CAND_W+:CAND_W] = best_q;
      end
    end
  endgenerate

  // Slots out
  wire [SIDE_W-1:0] side_out = sel_side_pipe[(DEPTH-1)*SIDE_W+:SIDE_W];
  wire [CAND_W-1:0] winner = sel_node[(NODES-1)*CAND_W+:CAND_W];

  assign sel_slot_valid = side_out[SIDE_VALID];
  assign sel_slot_first = side_out[SIDE_FIRST];
  assign sel_slot_last = side_out[SIDE_LAST];
  assign sel_slot_bank = side_out[SIDE_BANK];
  assign sel_slot_short = side_out[SIDE_SHORT];
  assign sel_slot_level = side_out[MFB_POS_W+:MFB_LEVEL_W];
  assign sel_slot_pos = side_out[MFB_POS_W-1:0];
  assign sel_slot_desc = sel_desc_q;
  assign sel_slot_y = sel_y_pipe[(DEPTH-1)*MFB_Y_W+:MFB_Y_W];
  assign sel_slot_gd = sel_gd_pipe[(DEPTH-1)*MFB_GDV_W+:MFB_GDV_W];
  assign sel_slot_sat = sel_sat_pipe[DEPTH-1];
  assign sel_slot_best = winner[MFB_TMPL_W+:MFB_SNR_W];
  assign sel_slot_best_k = winner[MFB_TMPL_W-1:0];

endmodule

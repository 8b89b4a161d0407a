// Tau template of a peak
//
// Every template gets its own vertex value, and the tau template is the lowest index with the
// largest one, found in a compare tree with one level per stage. In the large build the interior
// tau state is refined by the parabola over the vertex values of one width at tau 1, 2 and 4. We
// run that divide for both widths while the tree is still deciding, so the refinement is ready in
// step with the tree's result, and pick the winner's width at the end.
module mfb_peak_tau (
    clk,
    tau_before,
    tau_centre,
    tau_after,
    tau_state_s20,
    tau_refine_s20
);

  `include "mfb_defs.vh"

  localparam DEPTH = $clog2(MFB_TEMPLATES);
  localparam NODES = 2 * MFB_TEMPLATES - 1;
  localparam NODE_W = MFB_VERTEX_W + MFB_TMPL_W;
  localparam TAU_ON = (MFB_TAU_INTERIOR != 0);
  localparam REFINE_STEPS = MFB_FRAC_W - 1;
  localparam REFINE_W = MFB_VERTEX_W + 4;
  localparam DIFF_W = MFB_VERTEX_W + 1;
  localparam REFINE_DELAY = 2 * REFINE_STEPS;
  localparam ROUND_W = REFINE_STEPS - 1;

  // Stages: vertex values at 10, then the tree, and the refinement divide ending at 20
  localparam VERTEX_STAGE = 10;
  localparam REFINE_STAGE = VERTEX_STAGE + 2 + REFINE_DELAY;
  localparam TREE_WAIT = REFINE_STAGE - VERTEX_STAGE - DEPTH;
  localparam [MFB_TMPL_W-1:0] LOWER_BASE = TAU_ON ? 2 * (MFB_TAU_INTERIOR - 1) : 0;
  localparam [MFB_TMPL_W-1:0] MIDDLE_BASE = TAU_ON ? 2 * MFB_TAU_INTERIOR : 0;
  localparam [MFB_TMPL_W-1:0] UPPER_BASE = TAU_ON ? 2 * (MFB_TAU_INTERIOR + 1) : 0;
  localparam [MFB_TAUS_W-1:0] INTERIOR = MFB_TAU_INTERIOR;

  input wire clk;
  input wire [MFB_Y_W-1:0] tau_before;
  input wire [MFB_Y_W-1:0] tau_centre;
  input wire [MFB_Y_W-1:0] tau_after;
  output wire [MFB_TAUS_W-1:0] tau_state_s20;
  output wire [ROUND_W:0] tau_refine_s20;

  // Outputs of every template at n - 1, n and n + 1
  reg [MFB_Y_W-1:0] before_s1;
  reg [MFB_Y_W-1:0] centre_s1;
  reg [MFB_Y_W-1:0] after_s1;

  always @(posedge clk) begin
    before_s1 <= tau_before;
    centre_s1 <= tau_centre;
    after_s1  <= tau_after;
  end

  // Vertex values
  wire [MFB_TEMPLATES*MFB_VERTEX_W-1:0] value_s10;

  genvar tmpl;
  generate
    for (tmpl = 0; tmpl < MFB_TEMPLATES; tmpl = tmpl + 1) begin : g_vertex
      mfb_peak_vertex u_vertex (
          .clk             (clk),
          .vertex_before_s1(before_s1[tmpl*MFB_SNR_W+:MFB_SNR_W]),
          .vertex_centre_s1(centre_s1[tmpl*MFB_SNR_W+:MFB_SNR_W]),
          .vertex_after_s1 (after_s1[tmpl*MFB_SNR_W+:MFB_SNR_W]),
          .vertex_value_s10(value_s10[tmpl*MFB_VERTEX_W+:MFB_VERTEX_W])
      );
    end
  endgenerate

  // Compare tree, node n of level l at 2 * T - 2 * (T >> l) + n, each holding {value, index}
  // The root's value is not needed, only its index
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NODES*NODE_W-1:0] tau_node;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar level;
  genvar node;
  generate
    for (node = 0; node < MFB_TEMPLATES; node = node + 1) begin : g_leaf
      wire [MFB_TMPL_W-1:0] leaf_index = node;
      assign tau_node[node*NODE_W+:NODE_W] = {
        value_s10[node*MFB_VERTEX_W+:MFB_VERTEX_W], leaf_index
      };
    end

    for (level = 1; level <= DEPTH; level = level + 1) begin : g_level
      localparam BELOW = 2 * MFB_TEMPLATES - 2 * (MFB_TEMPLATES >> (level - 1));
      localparam HERE = 2 * MFB_TEMPLATES - 2 * (MFB_TEMPLATES >> level);

      for (node = 0; node < (MFB_TEMPLATES >> level); node = node + 1) begin : g_node
        wire [NODE_W-1:0] lower = tau_node[(BELOW+2*node)*NODE_W+:NODE_W];
        wire [NODE_W-1:0] upper = tau_node[(BELOW+2*node+1)*NODE_W+:NODE_W];
        wire signed [MFB_VERTEX_W-1:0] lower_value = lower[MFB_TMPL_W+:MFB_VERTEX_W];
        wire signed [MFB_VERTEX_W-1:0] upper_value = upper[MFB_TMPL_W+:MFB_VERTEX_W];
        reg [NODE_W-1:0] best_q;

        // The higher index wins only when strictly greater
        always @(posedge clk) begin
          best_q <= (upper_value > lower_value) ? upper : lower;
        end

        assign tau_node[(HERE+node)*NODE_W+:NODE_W] = best_q;
      end
    end
  endgenerate

  // Tau template, held until the refinement is ready
  wire [MFB_TMPL_W-1:0] winner = tau_node[(NODES-1)*NODE_W+:MFB_TMPL_W];
  reg [TREE_WAIT*MFB_TMPL_W-1:0] tau_tmpl_pipe;

  always @(posedge clk) begin
    tau_tmpl_pipe <= {tau_tmpl_pipe[(TREE_WAIT-1)*MFB_TMPL_W-1:0], winner};
  end

  // The width bit only picks the refinement, which the small build does not have
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MFB_TMPL_W-1:0] tmpl_s20 = tau_tmpl_pipe[(TREE_WAIT-1)*MFB_TMPL_W+:MFB_TMPL_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MFB_TAUS_W-1:0] state_s20 = tmpl_s20[MFB_TMPL_W-1:1];

  assign tau_state_s20 = state_s20;

  // Interior refinement for both widths, r = sign(c - a) ((floor(16 |c - a| / den) + 1) >> 1)
  generate
    if (TAU_ON) begin : g_refine
      wire [2*REFINE_STEPS-1:0] quot_s20;
      wire [1:0] neg_s20;
      wire [1:0] zero_s20;
      genvar width;

      for (width = 0; width < 2; width = width + 1) begin : g_width
        localparam LOWER_INT = LOWER_BASE + width;
        localparam MIDDLE_INT = MIDDLE_BASE + width;
        localparam UPPER_INT = UPPER_BASE + width;

        wire signed [MFB_VERTEX_W-1:0] lower_s10 = value_s10[LOWER_INT*MFB_VERTEX_W+:MFB_VERTEX_W];
        wire signed [MFB_VERTEX_W-1:0] middle_s10 = value_s10[MIDDLE_INT*MFB_VERTEX_W+:MFB_VERTEX_W];
        wire signed [MFB_VERTEX_W-1:0] upper_s10 = value_s10[UPPER_INT*MFB_VERTEX_W+:MFB_VERTEX_W];
        wire signed [DIFF_W-1:0] lower_wide = {lower_s10[MFB_VERTEX_W-1], lower_s10};
        wire signed [DIFF_W-1:0] upper_wide = {upper_s10[MFB_VERTEX_W-1], upper_s10};
        wire signed [DIFF_W-1:0] rise = upper_wide - lower_wide;
        wire signed [DIFF_W-1:0] fall = lower_wide - upper_wide;
        wire signed [DIFF_W-1:0] ends = upper_wide + lower_wide;

        // The denominator takes two stages, because both of its adds in one clock miss timing at
        // this width. The differences are registered alongside and the magnitude is picked a clock later.
        reg signed [DIFF_W-1:0] rise_s11;
        reg signed [DIFF_W-1:0] fall_s11;
        reg signed [DIFF_W-1:0] ends_s11;
        reg signed [MFB_VERTEX_W-1:0] middle_s11;

        always @(posedge clk) begin
          rise_s11   <= rise;
          fall_s11   <= fall;
          ends_s11   <= ends;
          middle_s11 <= middle_s10;
        end

        wire signed [REFINE_W-1:0] middle_four = {
          {(REFINE_W - MFB_VERTEX_W - 2) {middle_s11[MFB_VERTEX_W-1]}}, middle_s11, 2'b00
        };
        wire signed [REFINE_W-1:0] ends_two = {
          {(REFINE_W - DIFF_W - 1) {ends_s11[DIFF_W-1]}}, ends_s11, 1'b0
        };
        wire signed [REFINE_W-1:0] den_wide = middle_four - ends_two;

        reg [REFINE_W-1:0] mag_s12;
        reg [REFINE_W-1:0] den_s12;
        reg neg_s12;
        reg [REFINE_DELAY-1:0] neg_pipe;
        reg [REFINE_DELAY-1:0] zero_pipe;

        always @(posedge clk) begin
          mag_s12   <= {{(REFINE_W - DIFF_W) {1'b0}}, rise_s11[DIFF_W-1] ? fall_s11 : rise_s11};
          den_s12   <= den_wide;
          neg_s12   <= rise_s11[DIFF_W-1];
          neg_pipe  <= {neg_pipe[REFINE_DELAY-2:0], neg_s12};
          zero_pipe <= {zero_pipe[REFINE_DELAY-2:0], den_s12 == {REFINE_W{1'b0}}};
        end

        mfb_peak_div #(
            .WIDTH(REFINE_W),
            .STEPS(REFINE_STEPS),
            .SPLIT(1)
        ) u_div (
            .clk     (clk),
            .div_num (mag_s12),
            .div_den (den_s12),
            .div_quot(quot_s20[width*REFINE_STEPS+:REFINE_STEPS])
        );

        assign neg_s20[width]  = neg_pipe[REFINE_DELAY-1];
        assign zero_s20[width] = zero_pipe[REFINE_DELAY-1];
      end

      // Rounding to the nearest eighth, halves away from zero
      wire width_s20 = tmpl_s20[0];
      wire [REFINE_STEPS-1:0] quot = quot_s20[width_s20*REFINE_STEPS+:REFINE_STEPS];
      wire [ROUND_W:0] rounded = {1'b0, quot[REFINE_STEPS-1:1]} + {{ROUND_W{1'b0}}, quot[0]};
      wire refine_on = (state_s20 == INTERIOR) && !zero_s20[width_s20];

      wire [ROUND_W:0] signed_round = neg_s20[width_s20] ? -rounded : rounded;

      assign tau_refine_s20 = refine_on ? signed_round : {(ROUND_W + 1) {1'b0}};
    end else begin : g_no_refine
      assign tau_refine_s20 = {(ROUND_W + 1) {1'b0}};
    end
  endgenerate

endmodule

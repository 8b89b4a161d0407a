// FDMT stage 1 checks: the row streams between the levels and to the corner turn
module mfb_fdmt_tree_checker (
    clk,
    rst_n,
    stage_valid,
    stage_ready,
    stage_value,
    stage_first,
    stage_last,
    stage_odd,
    stage_beam,
    stage_index,
    stage_restart,
    tree_idle
);

  `include "mfb_fdmt_defs.vh"

  localparam int K = FDMT_LEVELS;
  localparam int BW = FDMT_BEAM_W;
  localparam int RW = FDMT_ROW_W;

  input logic clk;
  input logic rst_n;
  input logic [K:0] stage_valid;
  input logic [K:0] stage_ready;
  input logic [(K+1)*RW-1:0] stage_value;
  input logic [K:0] stage_first;
  input logic [K:0] stage_last;
  input logic [K:0] stage_odd;
  input logic [(K+1)*BW-1:0] stage_beam;
  input logic [(K+1)*64-1:0] stage_index;
  input logic [K:0] stage_restart;
  input logic tree_idle;

  // Nothing is checked until a first reset has been seen
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  for (genvar stage = 0; stage <= K; stage++) begin : g_stage
    wire valid = stage_valid[stage];
    wire take = stage_valid[stage] && stage_ready[stage];
    wire [RW-1:0] value = stage_value[stage*RW+:RW];
    wire [BW-1:0] beam = stage_beam[stage*BW+:BW];
    wire [63:0] index = stage_index[stage*64+:64];
    wire first = stage_first[stage];
    wire last = stage_last[stage];
    wire odd = stage_odd[stage];
    wire restart = stage_restart[stage];

    // $stable of these wide generate nets gave wrong values in the Verilator model, so the last
    // value is kept here
    logic held_last;
    logic [RW+3+BW+64:0] item_last;
    wire [RW+3+BW+64:0] item = {value, first, last, odd, beam, index, restart};
    always_ff @(posedge clk) begin
      held_last <= valid && !stage_ready[stage];
      item_last <= item;
    end

    assert property (held_last |-> valid && item == item_last)
    else $error("level %0d row changed before it was taken", stage);

    // Rows come spectrum by spectrum, the first row of a spectrum in an upper sub-band
    logic in_spectrum;
    logic [BW-1:0] beam_held;
    logic [63:0] index_held;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) in_spectrum <= 1'b0;
      else if (take) in_spectrum <= !last;
    end
    always_ff @(posedge clk) begin
      if (take && first) begin
        beam_held  <= beam;
        index_held <= index;
      end
    end

    assert property (valid |-> first == !in_spectrum)
    else $error("level %0d row marked first %0b in_spectrum a spectrum %0b", stage, first, in_spectrum);

    assert property (valid && first |-> !odd)
    else $error("level %0d spectrum starts in a lower sub-band", stage);

    assert property (valid && last |-> odd || stage == K)
    else $error("level %0d spectrum ends in an upper sub-band", stage);

    assert property (valid && in_spectrum |-> beam == beam_held && index == index_held)
    else $error("level %0d descriptor changed in_spectrum a spectrum", stage);

    assert property (valid && first |-> beam < FDMT_BEAMS)
    else $error("level %0d spectrum of beam %0d", stage, beam);

    cover property (valid && !stage_ready[stage]);
  end

  assert property (tree_idle |-> stage_valid == '0)
  else $error("stage 1 idle with a row offered");

endmodule

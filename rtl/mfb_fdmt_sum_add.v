// Adder of the second stage: the sample of every sub-band from its cache read, summed in a tree
// with one level a clock, less the output offset, shifted and saturated to 16 bits, into an output
// FIFO. A read is issued only when the FIFO has a place for it after everything in flight, so the
// output's backpressure never stalls the pipeline. The FIFO's head sits in registers that drive the
// output port, loaded from the FIFO's next state.
module mfb_fdmt_sum_add (
    clk,
    rst_n,
    regs_offset,
    regs_shift,
    read_valid,
    read_lane,
    read_keep,
    read_first,
    read_last,
    read_trial,
    cache_rdata,
    blk_beam,
    blk_index,
    blk_restart,
    set_go,
    trial_cut_next,
    add_room,
    add_empty,
    add_empty_next,
    add_cut,
    sum_valid,
    sum_ready,
    sum_sample,
    sum_first,
    sum_last,
    sum_beam,
    sum_trial,
    sum_index,
    sum_restart,
    add_cnt_saturate,
    add_cnt_plan_err
);

  `include "mfb_fdmt_defs.vh"

  localparam S = FDMT_SUBBANDS;
  localparam SW = FDMT_SUBBAND_W;
  localparam BW = FDMT_BEAM_W;
  localparam IW = FDMT_INDEX_W;
  localparam DW = FDMT_ACTIVE_TRIALS_W;
  localparam RW = FDMT_ROW_W;
  localparam SUM_W = FDMT_SUM_W;
  localparam DIFF_W = FDMT_DIFF_W;
  localparam OUT_W = FDMT_OUT_W;
  localparam DEPTH = 32;
  localparam PTR_W = 5;
  localparam TAG_W = DW + 3;
  localparam [PTR_W:0] FULL = DEPTH;
  localparam signed [DIFF_W-1:0] OUT_MAX = 32767;
  localparam signed [DIFF_W-1:0] OUT_MIN = -32768;

  input wire clk;
  input wire rst_n;

  input wire [FDMT_OFFSET_W-1:0] regs_offset;
  input wire [FDMT_SHIFT_W-1:0] regs_shift;

  input wire read_valid;
  input wire [S*3-1:0] read_lane;
  input wire [S-1:0] read_keep;
  input wire read_first;
  input wire read_last;
  input wire [DW-1:0] read_trial;
  input wire [S*FDMT_AXI_DATA_W-1:0] cache_rdata;

  input wire [BW-1:0] blk_beam;
  input wire [IW-1:0] blk_index;
  input wire blk_restart;

  input wire set_go;
  input wire trial_cut_next;

  output wire add_room;
  output wire add_empty;
  output wire add_empty_next;
  output reg add_cut;

  output reg sum_valid;
  input wire sum_ready;
  output wire [OUT_W-1:0] sum_sample;
  output wire sum_first;
  output wire sum_last;
  output wire [BW-1:0] sum_beam;
  output wire [DW-1:0] sum_trial;
  output wire [IW-1:0] sum_index;
  output wire sum_restart;

  output reg add_cnt_saturate;
  output reg add_cnt_plan_err;

  // Read stage: lane and keep of every sub-band, and the sample's tag
  reg read_s1;
  reg [S*3-1:0] lane_s1;
  reg [S-1:0] keep_s1;
  reg [TAG_W-1:0] tag_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
    end else begin
      read_s1 <= read_valid;
    end
  end

  always @(posedge clk) begin
    lane_s1 <= read_lane;
    keep_s1 <= read_keep;
    tag_s1  <= {read_trial, read_last, read_first, !(&read_keep)};
  end

  // Tree levels, level 0 holding the selected samples
  reg [SW+1:0] level_valid;
  reg [TAG_W-1:0] level_tag[0:SW];

  genvar level;
  genvar pair;
  generate
    for (level = 0; level <= SW; level = level + 1) begin : g_level
      localparam COUNT = S >> level;
      localparam WIDTH = RW + level;
      reg [COUNT*WIDTH-1:0] data;

      if (level == 0) begin : g_select
        for (pair = 0; pair < S; pair = pair + 1) begin : g_subband
          wire [FDMT_AXI_DATA_W-1:0] beat = cache_rdata[pair*FDMT_AXI_DATA_W+:FDMT_AXI_DATA_W];
          wire [2:0] lane = lane_s1[pair*3+:3];

          always @(posedge clk) begin
            data[pair*RW+:RW] <= keep_s1[pair] ? beat[lane*RW+:RW] : {RW{1'b0}};
          end
        end
      end else begin : g_add
        for (pair = 0; pair < COUNT; pair = pair + 1) begin : g_pair
          wire [WIDTH-2:0] upper = g_level[level-1].data[(2*pair+1)*(WIDTH-1)+:WIDTH-1];
          wire [WIDTH-2:0] lower = g_level[level-1].data[(2*pair)*(WIDTH-1)+:WIDTH-1];

          always @(posedge clk) begin
            data[pair*WIDTH+:WIDTH] <= {1'b0, upper} + {1'b0, lower};
          end
        end
      end
    end
  endgenerate

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_valid <= {(SW + 2) {1'b0}};
    end else begin
      level_valid <= {level_valid[SW:0], read_s1};
    end
  end

  always @(posedge clk) begin
    level_tag[0] <= tag_s1;
    for (stage = 1; stage <= SW; stage = stage + 1) begin
      level_tag[stage] <= level_tag[stage-1];
    end
  end

  // Offset, shift and saturation
  wire [SUM_W-1:0] total = g_level[SW].data;
  reg diff_valid;
  reg [TAG_W-1:0] diff_tag;
  reg signed [DIFF_W-1:0] diff;
  reg shift_valid;
  reg [TAG_W-1:0] shift_tag;
  reg signed [DIFF_W-1:0] shifted;
  reg out_valid;
  reg [TAG_W-1:0] out_tag;
  reg [OUT_W-1:0] out_sample;
  reg out_saturated;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_valid  <= 1'b0;
      shift_valid <= 1'b0;
      out_valid   <= 1'b0;
    end else begin
      diff_valid  <= level_valid[SW];
      shift_valid <= diff_valid;
      out_valid   <= shift_valid;
    end
  end

  always @(posedge clk) begin
    diff_tag <= level_tag[SW];
    diff <= $signed({{(DIFF_W - SUM_W) {1'b0}}, total}) - $signed({1'b0, regs_offset});
    shift_tag <= diff_tag;
    shifted <= diff >>> regs_shift;
    out_tag <= shift_tag;
    out_saturated <= (shifted > OUT_MAX) || (shifted < OUT_MIN);
    if (shifted > OUT_MAX) begin
      out_sample <= OUT_MAX[OUT_W-1:0];
    end else if (shifted < OUT_MIN) begin
      out_sample <= OUT_MIN[OUT_W-1:0];
    end else begin
      out_sample <= shifted[OUT_W-1:0];
    end
  end

  // Output FIFO and the count of samples in flight
  reg [OUT_W-1:0] fifo_sample[0:DEPTH-1];
  reg [TAG_W-1:1] fifo_tag[0:DEPTH-1];
  reg [PTR_W-1:0] fifo_wr;
  reg [PTR_W-1:0] fifo_rd;
  reg [PTR_W:0] fifo_count;
  reg [PTR_W:0] in_flight;

  // A cut set's samples from the first block not yet begun are dropped at the FIFO's head. A sample
  // once offered stays offered until it is taken. The sequencer's cut is taken a clock ahead, so
  // the port's valid can be a flop, and a disable therefore reaches the head a clock after it
  // takes effect.
  reg offer_held;
  reg cut_held;
  reg [OUT_W-1:0] head_sample;
  reg [TAG_W-1:1] head_tag;
  wire head_present = fifo_count != {(PTR_W + 1) {1'b0}};
  wire head_cut = add_cut || (cut_held && head_tag[1] && !offer_held);
  wire fifo_pop = head_present && (head_cut || sum_ready);

  // Head at the next clock: the entry behind the one taken, the sample entering an empty FIFO,
  // or the same head
  wire [PTR_W:0] fifo_count_next = fifo_count + {{PTR_W{1'b0}}, out_valid} -
      {{PTR_W{1'b0}}, fifo_pop};
  wire [PTR_W:0] in_flight_next = in_flight + {{PTR_W{1'b0}}, read_valid} -
      {{PTR_W{1'b0}}, out_valid};
  wire [PTR_W-1:0] fifo_rd_after = fifo_rd + 1'b1;
  wire head_from_out = fifo_pop ? (fifo_count == {{PTR_W{1'b0}}, 1'b1}) : !head_present;
  wire [OUT_W-1:0] head_sample_next = head_from_out ? out_sample :
      (fifo_pop ? fifo_sample[fifo_rd_after] : head_sample);
  wire [TAG_W-1:1] head_tag_next = head_from_out ? out_tag[TAG_W-1:1] :
      (fifo_pop ? fifo_tag[fifo_rd_after] : head_tag);
  wire add_cut_next = !set_go && (add_cut || (head_present && head_cut));
  wire offer_held_next = sum_valid && !sum_ready;
  wire head_cut_next = add_cut_next || (trial_cut_next && head_tag_next[1] && !offer_held_next);
  wire sum_valid_next = (fifo_count_next != {(PTR_W + 1) {1'b0}}) && !head_cut_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr <= {PTR_W{1'b0}};
      fifo_rd <= {PTR_W{1'b0}};
      fifo_count <= {(PTR_W + 1) {1'b0}};
      in_flight <= {(PTR_W + 1) {1'b0}};
      add_cnt_saturate <= 1'b0;
      add_cnt_plan_err <= 1'b0;
      add_cut <= 1'b0;
      offer_held <= 1'b0;
      cut_held <= 1'b0;
      sum_valid <= 1'b0;
    end else begin
      offer_held <= offer_held_next;
      cut_held <= trial_cut_next;
      sum_valid <= sum_valid_next;
      add_cut <= add_cut_next;
      if (out_valid) begin
        fifo_wr <= fifo_wr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd <= fifo_rd_after;
      end
      fifo_count <= fifo_count_next;
      in_flight <= in_flight_next;
      add_cnt_saturate <= out_valid && out_saturated;
      add_cnt_plan_err <= out_valid && out_tag[0];
    end
  end

  always @(posedge clk) begin
    head_sample <= head_sample_next;
    head_tag <= head_tag_next;
  end

  always @(posedge clk) begin
    if (out_valid) begin
      fifo_sample[fifo_wr] <= out_sample;
      fifo_tag[fifo_wr] <= out_tag[TAG_W-1:1];
    end
  end

  assign add_room = (fifo_count + in_flight) < FULL;
  assign add_empty = (fifo_count == {(PTR_W + 1) {1'b0}}) && (in_flight == {(PTR_W + 1) {1'b0}});
  assign add_empty_next = (fifo_count_next == {(PTR_W + 1) {1'b0}}) &&
      (in_flight_next == {(PTR_W + 1) {1'b0}});

  assign sum_sample = head_sample;
  assign sum_first = head_tag[1];
  assign sum_last = head_tag[2];
  assign sum_trial = head_tag[TAG_W-1:3];
  assign sum_beam = blk_beam;
  assign sum_index = blk_index;
  assign sum_restart = blk_restart;

endmodule

// Output framing in the bank's input stream format. A block's first sample from the sum unit
// adds its header beat, and every fourth sample closes a data beat, so a sample makes at most one
// beat. Beats wait in a two-entry buffer whose fill alone gives the ready toward the sum unit, so
// that the bank's ready never reaches it in the same clock.
module mfb_fdmt_out (
    clk,
    rst_n,
    sum_valid,
    sum_ready,
    sum_sample,
    sum_first,
    sum_last,
    sum_beam,
    sum_trial,
    sum_index,
    sum_restart,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tlast,
    out_idle
);

  `include "mfb_fdmt_defs.vh"

  localparam PTR_W = 1;
  localparam COUNT_W = 2;
  localparam [COUNT_W-1:0] DEPTH = 2'd2;
  localparam TUSER_W = 16;
  localparam BEAT_W = 64 + TUSER_W + 1;
  localparam BEAT_TUSER_LSB = 64;
  localparam BEAT_TLAST = 64 + TUSER_W;
  localparam LANE_W = 2;
  localparam [LANE_W-1:0] LANE_LAST = 2'd3;

  input wire clk;
  input wire rst_n;

  // Samples from the sum unit
  input wire sum_valid;
  output wire sum_ready;
  input wire [15:0] sum_sample;
  input wire sum_first;
  input wire sum_last;
  input wire [FDMT_BEAM_W-1:0] sum_beam;
  input wire [FDMT_OH_TRIAL_W-1:0] sum_trial;
  input wire [63:0] sum_index;
  input wire sum_restart;

  // Stream to the bank
  output wire [63:0] m_axis_tdata;
  output wire [15:0] m_axis_tuser;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire m_axis_tlast;

  output wire out_idle;

  // Samples are taken only once out of reset
  reg out_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_live <= 1'b0;
    end else begin
      out_live <= 1'b1;
    end
  end

  // Beat buffer
  reg [BEAT_W-1:0] beat_q[0:1];
  reg [PTR_W-1:0] write_ptr;
  reg [PTR_W-1:0] read_ptr;
  reg [COUNT_W-1:0] count;

  // Lanes of the open data beat
  reg [LANE_W-1:0] lane;
  reg [47:0] pack;
  reg block_open;

  assign sum_ready = out_live && (count != DEPTH);
  assign m_axis_tvalid = (count != {COUNT_W{1'b0}});
  assign m_axis_tdata = beat_q[read_ptr][63:0];
  assign m_axis_tuser = beat_q[read_ptr][BEAT_TUSER_LSB+:TUSER_W];
  assign m_axis_tlast = beat_q[read_ptr][BEAT_TLAST];
  assign out_idle = !block_open && (count == {COUNT_W{1'b0}});

  wire take = sum_valid && sum_ready;
  wire pop = m_axis_tvalid && m_axis_tready;

  // Beats made by this sample
  reg [TUSER_W-1:0] header_tuser;

  always @* begin
    header_tuser = {TUSER_W{1'b0}};
    header_tuser[FDMT_OH_HEADER_BIT] = 1'b1;
    header_tuser[FDMT_OH_BEAM_LSB+:FDMT_BEAM_W] = sum_beam;
    header_tuser[FDMT_OH_TRIAL_LSB+:FDMT_OH_TRIAL_W] = sum_trial;
    header_tuser[FDMT_OH_FIRST_BIT] = sum_restart;
  end

  wire [BEAT_W-1:0] header_beat = {1'b0, header_tuser, sum_index};

  wire [LANE_W-1:0] sample_lane = sum_first ? {LANE_W{1'b0}} : lane;
  wire [47:0] pack_now = sum_first ? 48'd0 : pack;
  wire beat_closes = (sample_lane == LANE_LAST);
  reg [63:0] data_word;

  always @* begin
    data_word = {16'd0, pack_now};
    data_word[sample_lane*16+:16] = sum_sample;
  end

  wire [BEAT_W-1:0] data_beat = {sum_last, {TUSER_W{1'b0}}, data_word};

  wire push = take && (sum_first || beat_closes);

  always @(posedge clk) begin
    if (push) begin
      beat_q[write_ptr] <= sum_first ? header_beat : data_beat;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {PTR_W{1'b0}};
      read_ptr <= {PTR_W{1'b0}};
      count <= {COUNT_W{1'b0}};
      lane <= {LANE_W{1'b0}};
      pack <= 48'd0;
      block_open <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count <= count + {1'b0, push} - {1'b0, pop};

      if (take) begin
        lane <= beat_closes ? {LANE_W{1'b0}} : sample_lane + 1'b1;
        pack <= beat_closes ? 48'd0 : data_word[47:0];
        block_open <= !sum_last;
      end
    end
  end

endmodule

// Octave decimator and slot scheduler
//
// We take one beat of four raw samples at a time from the ingest FIFO and issue the block in
// post-order: each raw sample, then every level sample that it completes, one slot per clock.
// A level sample is the sum of the last slot (its odd child) and the even child held in a
// per-level register, so the tree needs one adder. Slots are only issued while the clustering
// FIFO has room for one bundle from every slot still in flight.
module mfb_dec (
    clk,
    rst_n,
    ingest_smp_valid,
    ingest_smp_ready,
    ingest_smp_data,
    ingest_smp_pad,
    ingest_smp_last,
    ingest_smp_short,
    ctx_ser_valid,
    ctx_ser_ready,
    ctx_ser_desc,
    ctx_ser_bank,
    clus_fifo_free,
    time_slot_done,
    dec_slot_valid,
    dec_slot_level,
    dec_slot_pos,
    dec_slot_first,
    dec_slot_last,
    dec_slot_bank,
    dec_slot_desc,
    dec_slot_short,
    dec_slot_pad,
    dec_slot_data,
    dec_idle
);

  `include "mfb_defs.vh"

  localparam CREDIT_W = 8;
  localparam integer LAST_SAMPLE_INT = MFB_BLOCK - 1;
  localparam [MFB_POS_W-1:0] LAST_SAMPLE = LAST_SAMPLE_INT[MFB_POS_W-1:0];
  localparam [MFB_LEVEL_W-1:0] TOP_LEVEL = MFB_LEVELS - 1;

  input wire clk;
  input wire rst_n;

  input wire ingest_smp_valid;
  output wire ingest_smp_ready;
  input wire [63:0] ingest_smp_data;
  input wire ingest_smp_pad;
  input wire ingest_smp_last;
  input wire ingest_smp_short;

  input wire ctx_ser_valid;
  output wire ctx_ser_ready;
  input wire [MFB_DESC_W-1:0] ctx_ser_desc;
  input wire ctx_ser_bank;

  input wire [6:0] clus_fifo_free;
  input wire time_slot_done;

  output reg dec_slot_valid;
  output reg [MFB_LEVEL_W-1:0] dec_slot_level;
  output reg [MFB_POS_W-1:0] dec_slot_pos;
  output reg dec_slot_first;
  output reg dec_slot_last;
  output reg dec_slot_bank;
  output reg [MFB_DESC_W-1:0] dec_slot_desc;
  output reg dec_slot_short;
  output reg dec_slot_pad;
  output reg [MFB_LSAMP_W-1:0] dec_slot_data;
  output wire dec_idle;

  // Beat register
  reg beat_valid;
  reg [63:0] beat_data;
  reg beat_pad;
  reg beat_short;

  // Scheduler position: raw sample and the level of the next slot
  reg [MFB_POS_W-1:0] dec_sample;
  reg [MFB_LEVEL_W-1:0] dec_level;

  // Even children waiting for their partner, one per level below the top
  reg [MFB_LSAMP_W-1:0] dec_half[0:MFB_LEVELS-2];
  reg [MFB_LEVELS-2:0] dec_half_pad;

  // Slots issued and not yet seen by the time unit
  reg [CREDIT_W-1:0] dec_in_flight;
  reg dec_done_q;

  wire [1:0] beat_lane = dec_sample[1:0];
  wire raw_turn = (dec_level == 0);
  wire series_start = raw_turn && (dec_sample == 0);
  wire credit_ok = (dec_in_flight < {1'b0, clus_fifo_free});

  // Issue decision
  wire raw_ready = credit_ok && raw_turn && beat_valid;
  wire issue_raw = raw_ready && (!series_start || ctx_ser_valid);
  wire issue_climb = credit_ok && !raw_turn;
  wire issue = issue_raw || issue_climb;
  wire beat_done = issue_raw && (beat_lane == 2'd3);

  assign ctx_ser_ready = raw_ready && series_start;
  assign ingest_smp_ready = !beat_valid || beat_done;

  // Raw sample of the current lane
  reg [MFB_RAW_W-1:0] raw_sample;
  always @(*) begin
    case (beat_lane)
      2'd0: raw_sample = beat_data[15:0];
      2'd1: raw_sample = beat_data[31:16];
      2'd2: raw_sample = beat_data[47:32];
      default: raw_sample = beat_data[63:48];
    endcase
  end

  // Next slot value
  wire [MFB_LSAMP_W-1:0] raw_value = {
    {(MFB_LSAMP_W - MFB_RAW_W) {raw_sample[MFB_RAW_W-1]}}, raw_sample
  };
  reg [MFB_LSAMP_W-1:0] half_value;
  reg half_pad;
  integer level;
  always @(*) begin
    half_value = dec_half[0];
    half_pad   = dec_half_pad[0];
    for (level = 1; level < MFB_LEVELS - 1; level = level + 1) begin
      if (dec_level == level[MFB_LEVEL_W-1:0] + 1'b1) begin
        half_value = dec_half[level];
        half_pad   = dec_half_pad[level];
      end
    end
  end

  wire [MFB_LSAMP_W-1:0] climb_value = half_value + dec_slot_data;
  wire climb_pad = half_pad | dec_slot_pad;
  wire [MFB_LSAMP_W-1:0] next_value = raw_turn ? raw_value : climb_value;
  wire next_pad = raw_turn ? beat_pad : climb_pad;
  wire [MFB_POS_W-1:0] next_pos = dec_sample >> dec_level;

  // A slot climbs again when its position is odd and a level is left above it
  wire next_odd = next_pos[0];
  wire next_top = (dec_level == TOP_LEVEL);
  wire climb_more = next_odd && !next_top;
  wire next_last = next_top && (dec_sample == LAST_SAMPLE);

  // Beat register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_pad   <= 1'b0;
      beat_short <= 1'b0;
    end else if (ingest_smp_ready) begin
      beat_valid <= ingest_smp_valid;
      beat_pad   <= ingest_smp_pad;
      beat_short <= ingest_smp_short && ingest_smp_last;
    end
  end

  always @(posedge clk) begin
    if (ingest_smp_ready && ingest_smp_valid) begin
      beat_data <= ingest_smp_data;
    end
  end

  // Scheduler position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_sample <= {MFB_POS_W{1'b0}};
      dec_level  <= {MFB_LEVEL_W{1'b0}};
    end else if (issue) begin
      if (climb_more) begin
        dec_level <= dec_level + 1'b1;
      end else begin
        dec_level  <= {MFB_LEVEL_W{1'b0}};
        dec_sample <= next_last ? {MFB_POS_W{1'b0}} : dec_sample + 1'b1;
      end
    end
  end

  // Even children
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_half_pad <= {(MFB_LEVELS - 1) {1'b0}};
    end else begin
      for (level = 0; level < MFB_LEVELS - 1; level = level + 1) begin
        if (issue && !next_odd && (dec_level == level[MFB_LEVEL_W-1:0])) begin
          dec_half_pad[level] <= next_pad;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (level = 0; level < MFB_LEVELS - 1; level = level + 1) begin
      if (issue && !next_odd && (dec_level == level[MFB_LEVEL_W-1:0])) begin
        dec_half[level] <= next_value;
      end
    end
  end

  // Slot output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_slot_valid <= 1'b0;
      dec_slot_level <= {MFB_LEVEL_W{1'b0}};
      dec_slot_pos   <= {MFB_POS_W{1'b0}};
      dec_slot_first <= 1'b0;
      dec_slot_last  <= 1'b0;
      dec_slot_bank  <= 1'b0;
      dec_slot_desc  <= {MFB_DESC_W{1'b0}};
      dec_slot_short <= 1'b0;
      dec_slot_pad   <= 1'b0;
      dec_slot_data  <= {MFB_LSAMP_W{1'b0}};
    end else begin
      dec_slot_valid <= issue;
      if (issue) begin
        dec_slot_level <= dec_level;
        dec_slot_pos   <= next_pos;
        dec_slot_first <= series_start;
        dec_slot_last  <= next_last;
        dec_slot_pad   <= next_pad;
        dec_slot_data  <= next_value;
      end
      if (issue_raw && series_start) begin
        dec_slot_desc <= ctx_ser_desc;
        dec_slot_bank <= ctx_ser_bank;
      end
      if (issue_raw && (dec_sample == LAST_SAMPLE)) begin
        dec_slot_short <= beat_short;
      end
    end
  end

  // Slot credits
  // The done pulse is taken a clock late so a free count that lags its FIFO write by one
  // clock still covers every slot in flight.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_done_q    <= 1'b0;
      dec_in_flight <= {CREDIT_W{1'b0}};
    end else begin
      dec_done_q <= time_slot_done;
      case ({
        issue, dec_done_q
      })
        2'b10:   dec_in_flight <= dec_in_flight + 1'b1;
        2'b01:   dec_in_flight <= dec_in_flight - 1'b1;
        default: dec_in_flight <= dec_in_flight;
      endcase
    end
  end

  assign dec_idle = !beat_valid && series_start && (dec_in_flight == 0);

endmodule

// Member log and carried member trace
//
// Entries that are not carried keep one member log word per trial with the extent of their
// members within reach of the next block, in trial order, and one owner tag per word in flops is
// renamed in parallel when its entry folds into another or leaves the table. At the close of a block set the words of carried entries are copied,
// still in trial order, into the beam's trace region. In the beam's next block set they are read
// back one at a time after each start event, moved from the old set's time base to the new one
// with the new set's link length added, and handed to the table's extent window.
module mfb_clus_trace (
    clk,
    rst_n,
    trace_open_valid,
    trace_open_beam,
    trace_open_index,
    trace_open_origin,
    trace_open_link,
    trace_record_valid,
    trace_record_addr,
    trace_record_index,
    trace_record_trial,
    trace_record_lo,
    trace_record_hi,
    trace_record_count,
    trace_drop_valid,
    trace_drop_addr,
    trace_fold_valid,
    trace_fold_from,
    trace_fold_to,
    trace_fate_valid,
    trace_fate_index,
    trace_fate_carry,
    trace_fate_slot,
    trace_load_valid,
    trace_load_index,
    trace_copy,
    trace_copy_done,
    trace_deliver,
    trace_trial,
    trace_deliver_done,
    trace_pending,
    trace_word_valid,
    trace_word_index,
    trace_word_slot,
    trace_word_lo,
    trace_word_hi
);

  `include "mfb_defs.vh"
  `include "mfb_clus_entry.vh"

  localparam TW = MFB_CLUS_TIME_W;
  localparam RW = MFB_REL_W;
  localparam SHIFT_W = RW + 1;
  localparam BEAM_ADDR_W = (MFB_BEAMS > 1) ? $clog2(MFB_BEAMS) : 1;
  localparam REGION_ADDR_W = BEAM_ADDR_W + MFB_RECORD_W;
  localparam CW = MFB_RECORD_COUNT_W;
  localparam N = MFB_OPEN;

  input wire clk;
  input wire rst_n;
  input wire trace_open_valid;
  input wire [BEAM_ADDR_W-1:0] trace_open_beam;
  input wire [TW-1:0] trace_open_index;
  input wire [TW-1:0] trace_open_origin;
  input wire [MFB_LINK_W-1:0] trace_open_link;
  input wire trace_record_valid;
  input wire [MFB_RECORD_W-1:0] trace_record_addr;
  input wire [MFB_OPEN_W-1:0] trace_record_index;
  input wire [MFB_TRIAL_W-1:0] trace_record_trial;
  input wire [RW-1:0] trace_record_lo;
  input wire [RW-1:0] trace_record_hi;
  input wire [CW-1:0] trace_record_count;
  input wire trace_drop_valid;
  input wire [MFB_RECORD_W-1:0] trace_drop_addr;
  input wire trace_fold_valid;
  input wire [MFB_OPEN_W-1:0] trace_fold_from;
  input wire [MFB_OPEN_W-1:0] trace_fold_to;
  input wire trace_fate_valid;
  input wire [MFB_OPEN_W-1:0] trace_fate_index;
  input wire trace_fate_carry;
  input wire [MFB_OPEN_W-1:0] trace_fate_slot;
  input wire trace_load_valid;
  input wire [MFB_OPEN_W-1:0] trace_load_index;
  input wire trace_copy;
  output wire trace_copy_done;
  input wire trace_deliver;
  input wire [MFB_TRIAL_W-1:0] trace_trial;
  output wire trace_deliver_done;
  output wire trace_pending;
  output reg trace_word_valid;
  output reg [MFB_OPEN_W-1:0] trace_word_index;
  output reg [1:0] trace_word_slot;
  output reg [RW-1:0] trace_word_lo;
  output reg [RW-1:0] trace_word_hi;

  reg [BEAM_ADDR_W-1:0] beam_slot;
  reg carried_any;

  // Owner tags of the member log: valid, carried, and a table index or carry slot
  reg [MFB_RECORD-1:0] log_valid;
  reg [MFB_RECORD-1:0] log_carried;
  reg [MFB_RECORD*MFB_OPEN_W-1:0] log_owner;

  // Carry slot tags: the table index that holds each carried entry of the open set
  reg [N-1:0] slot_valid;
  reg [N*MFB_OPEN_W-1:0] slot_owner;

  integer word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid   <= {MFB_RECORD{1'b0}};
      log_carried <= {MFB_RECORD{1'b0}};
      log_owner   <= {(MFB_RECORD * MFB_OPEN_W) {1'b0}};
    end else begin
      for (word = 0; word < MFB_RECORD; word = word + 1) begin
        if (trace_open_valid) begin
          log_valid[word] <= 1'b0;
        end else if (trace_record_valid && (trace_record_addr == word[MFB_RECORD_W-1:0])) begin
          log_valid[word] <= 1'b1;
          log_carried[word] <= 1'b0;
          log_owner[word*MFB_OPEN_W+:MFB_OPEN_W] <= trace_record_index;
        end else if (trace_drop_valid && (trace_drop_addr == word[MFB_RECORD_W-1:0])) begin
          log_valid[word] <= 1'b0;
        end else if (log_valid[word] && !log_carried[word]) begin
          if (trace_fold_valid && (log_owner[word*MFB_OPEN_W+:MFB_OPEN_W] == trace_fold_from)) begin
            log_owner[word*MFB_OPEN_W+:MFB_OPEN_W] <= trace_fold_to;
          end
          if (trace_fate_valid && (log_owner[word*MFB_OPEN_W+:MFB_OPEN_W] == trace_fate_index)) begin
            log_valid[word] <= trace_fate_carry;
            log_carried[word] <= 1'b1;
            log_owner[word*MFB_OPEN_W+:MFB_OPEN_W] <= trace_fate_slot;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= {N{1'b0}};
      slot_owner <= {(N * MFB_OPEN_W) {1'b0}};
    end else begin
      for (word = 0; word < N; word = word + 1) begin
        if (trace_open_valid) begin
          slot_valid[word] <= 1'b0;
        end else if (trace_load_valid && (trace_load_index == word[MFB_OPEN_W-1:0])) begin
          slot_valid[word] <= 1'b1;
          slot_owner[word*MFB_OPEN_W+:MFB_OPEN_W] <= trace_load_index;
        end else if (slot_valid[word]) begin
          if (trace_fold_valid && (slot_owner[word*MFB_OPEN_W+:MFB_OPEN_W] == trace_fold_from)) begin
            slot_owner[word*MFB_OPEN_W+:MFB_OPEN_W] <= trace_fold_to;
          end
          if (trace_fate_valid && (slot_owner[word*MFB_OPEN_W+:MFB_OPEN_W] == trace_fate_index)) begin
            slot_valid[word] <= 1'b0;
          end
        end
      end
    end
  end

  // Member log
  reg [CW-1:0] copy_read;
  reg copy_pending;
  reg copy_keep;
  reg [MFB_OPEN_W-1:0] copy_slot;
  reg [CW-1:0] copy_write;
  wire [MFB_LOG_W-1:0] log_rdata;
  wire copy_issue = trace_copy && carried_any && (copy_read != trace_record_count);
  wire [MFB_RECORD_W-1:0] copy_addr = copy_read[MFB_RECORD_W-1:0];

  assign trace_copy_done = trace_copy && (!carried_any || (!copy_issue && !copy_pending));

  mfb_ram_sp #(
      .WIDTH (MFB_LOG_W),
      .DEPTH (MFB_RECORD),
      .ADDR_W(MFB_RECORD_W)
  ) u_log (
      .clk      (clk),
      .ram_en   (trace_record_valid || copy_issue),
      .ram_we   (trace_record_valid),
      .ram_addr (trace_record_valid ? trace_record_addr : copy_addr),
      .ram_wdata({trace_record_hi, trace_record_lo, trace_record_trial}),
      .ram_rdata(log_rdata)
  );

  // Trace regions, one per beam
  reg [CW-1:0] region_count[0:MFB_BEAMS-1];
  reg [CW-1:0] read_next;
  reg [CW-1:0] read_count;
  reg read_pending;
  reg look_valid;
  reg [MFB_TRACE_W-1:0] look;
  wire [MFB_TRACE_W-1:0] region_rdata;
  wire region_write = copy_pending && copy_keep;

  wire [MFB_TRIAL_W-1:0] look_trial = look[MFB_LOG_TRIAL_LSB+:MFB_TRIAL_W];
  wire [MFB_OPEN_W-1:0] look_slot = look[MFB_TRACE_SLOT_LSB+:MFB_OPEN_W];
  wire [MFB_TRIAL_W:0] look_above = {1'b0, look_trial} + 1'b1;
  wire [MFB_TRIAL_W:0] trial_above = {1'b0, trace_trial} + 1'b1;
  wire look_behind = look_above < {1'b0, trace_trial};
  wire look_ahead = {1'b0, look_trial} > trial_above;
  wire look_consume = trace_deliver && look_valid && !look_ahead;
  wire read_issue = trace_deliver && !read_pending && (!look_valid || look_consume) &&
      (read_next != read_count);
  wire [1:0] look_offset = look_trial[1:0] + 2'd1 - trace_trial[1:0];

  // Time base of the beam's last set less that of the new one, with the link length taken off
  // and added for the two bounds. Any shift beyond the span of a set's times gives the same
  // clamped bound, so the shifts are clamped to that span first.
  reg [TW-1:0] open_delta;
  reg [MFB_LINK_W-1:0] open_link;
  reg [SHIFT_W-1:0] shift_lo;
  reg [SHIFT_W-1:0] shift_hi;
  wire signed [TW+1:0] delta_wide = {{2{open_delta[TW-1]}}, open_delta};
  wire signed [TW+1:0] link_wide = {{(TW + 2 - MFB_LINK_W) {1'b0}}, open_link};
  wire signed [TW+1:0] shift_lo_wide = delta_wide - link_wide;
  wire signed [TW+1:0] shift_hi_wide = delta_wide + link_wide;
  wire [RW-1:0] look_lo = look[MFB_LOG_LO_LSB+:RW];
  wire [RW-1:0] look_hi = look[MFB_LOG_HI_LSB+:RW];
  wire signed [MFB_REACH_WIDE_W-1:0] bound_lo_wide =
      {{(MFB_REACH_WIDE_W - RW) {look_lo[RW-1]}}, look_lo} +
      {{(MFB_REACH_WIDE_W - SHIFT_W) {shift_lo[SHIFT_W-1]}}, shift_lo};
  wire signed [MFB_REACH_WIDE_W-1:0] bound_hi_wide =
      {{(MFB_REACH_WIDE_W - RW) {look_hi[RW-1]}}, look_hi} +
      {{(MFB_REACH_WIDE_W - SHIFT_W) {shift_hi[SHIFT_W-1]}}, shift_hi};

  localparam signed [TW+1:0] SHIFT_MIN = -MFB_REACH_SPAN;
  localparam signed [TW+1:0] SHIFT_MAX = MFB_REACH_SPAN;

  function [SHIFT_W-1:0] shift_clamp;
    input signed [TW+1:0] value;
    begin
      if (value < SHIFT_MIN) begin
        shift_clamp = SHIFT_MIN[SHIFT_W-1:0];
      end else if (value > SHIFT_MAX) begin
        shift_clamp = SHIFT_MAX[SHIFT_W-1:0];
      end else begin
        shift_clamp = value[SHIFT_W-1:0];
      end
    end
  endfunction

  assign trace_deliver_done = trace_deliver && !read_pending && !read_issue &&
      (!look_valid || look_ahead);
  assign trace_pending = look_valid || (read_next != read_count);

  mfb_ram_sp #(
      .WIDTH (MFB_TRACE_W),
      .DEPTH (MFB_BEAMS * MFB_RECORD),
      .ADDR_W(REGION_ADDR_W)
  ) u_region (
      .clk(clk),
      .ram_en(region_write || read_issue),
      .ram_we(region_write),
      .ram_addr({
        beam_slot, region_write ? copy_write[MFB_RECORD_W-1:0] : read_next[MFB_RECORD_W-1:0]
      }),
      .ram_wdata({copy_slot, log_rdata}),
      .ram_rdata(region_rdata)
  );

  integer beam;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_slot <= {BEAM_ADDR_W{1'b0}};
      carried_any <= 1'b0;
      copy_read <= {CW{1'b0}};
      copy_pending <= 1'b0;
      copy_write <= {CW{1'b0}};
      read_next <= {CW{1'b0}};
      read_count <= {CW{1'b0}};
      read_pending <= 1'b0;
      look_valid <= 1'b0;
      trace_word_valid <= 1'b0;
      for (beam = 0; beam < MFB_BEAMS; beam = beam + 1) begin
        region_count[beam] <= {CW{1'b0}};
      end
    end else begin
      // open a block set
      if (trace_open_valid) begin
        beam_slot   <= trace_open_beam;
        carried_any <= 1'b0;
        copy_read   <= {CW{1'b0}};
        copy_write  <= {CW{1'b0}};
        read_next   <= {CW{1'b0}};
        read_count  <= region_count[trace_open_beam];
        look_valid  <= 1'b0;
      end
      if (trace_fate_valid && trace_fate_carry) begin
        carried_any <= 1'b1;
      end

      // copy of the carried words at the close
      copy_pending <= copy_issue;
      if (copy_issue) begin
        copy_read <= copy_read + 1'b1;
      end
      if (region_write) begin
        copy_write <= copy_write + 1'b1;
      end
      if (trace_copy_done) begin
        region_count[beam_slot] <= carried_any ? copy_write : {CW{1'b0}};
      end

      // delivery after a start event
      read_pending <= read_issue;
      if (read_issue) begin
        read_next <= read_next + 1'b1;
      end
      if (read_pending) begin
        look_valid <= 1'b1;
      end else if (look_consume) begin
        look_valid <= 1'b0;
      end
      trace_word_valid <= look_consume && !look_behind && slot_valid[look_slot];
    end
  end

  always @(posedge clk) begin
    if (copy_issue) begin
      copy_keep <= log_valid[copy_addr] && log_carried[copy_addr];
      copy_slot <= log_owner[copy_addr*MFB_OPEN_W+:MFB_OPEN_W];
    end
    if (read_pending) begin
      look <= region_rdata;
    end
    trace_word_index <= slot_owner[look_slot*MFB_OPEN_W+:MFB_OPEN_W];
    trace_word_slot <= look_offset;
    trace_word_lo <= reach_clamp(bound_lo_wide);
    trace_word_hi <= reach_clamp(bound_hi_wide);

    if (trace_open_valid) begin
      open_delta <= trace_open_origin - trace_open_index;
      open_link  <= trace_open_link;
    end
    shift_lo <= shift_clamp(shift_lo_wide);
    shift_hi <= shift_clamp(shift_hi_wide);
  end

endmodule

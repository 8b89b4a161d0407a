// Member log and carried member trace
//
// Entries that are not carried keep one member log word per trial with the extent of their
// members within reach of the next block, in trial order. Every word names its owner by the
// address of the first word of its cluster, and a fold points the later of two such first words at
// the earlier, so the owners form a forest in RAM whose links only point to lower addresses. At the
// close of a block set one pass in address order resolves every word to its root's carry slot and
// copies the carried words into the beam's trace region. In the beam's next block set they are read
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
  localparam FATE_W = MFB_OPEN_W + 1;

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

  // First word of each table index's cluster, which names the owner of the entry's words
  reg [N-1:0] life_valid;
  reg [N*MFB_RECORD_W-1:0] life_first;

  // First word of the cluster that each carry slot of the open set took
  reg [N-1:0] root_valid;
  reg [N*MFB_RECORD_W-1:0] root_first;

  // Words whose extent went into another word of the same entry and trial
  reg [MFB_RECORD-1:0] word_dropped;

  // Carry slot tags: the table index that holds each carried entry of the open set
  reg [N-1:0] slot_valid;
  reg [N*MFB_OPEN_W-1:0] slot_owner;

  integer word;

  // An entry without a first word has no word at all, so its first write takes a fresh address,
  // which becomes its name. A word written by the entry that it names stays a root.
  wire record_life_valid = life_valid[trace_record_index];
  wire [MFB_RECORD_W-1:0] record_life = record_life_valid ?
      life_first[trace_record_index*MFB_RECORD_W+:MFB_RECORD_W] : trace_record_addr;

  // A fold of two named entries keeps the lower name and points the higher one at it
  wire fold_from_valid = life_valid[trace_fold_from];
  wire fold_to_valid = life_valid[trace_fold_to];
  wire [MFB_RECORD_W-1:0] fold_from_first = life_first[trace_fold_from*MFB_RECORD_W+:MFB_RECORD_W];
  wire [MFB_RECORD_W-1:0] fold_to_first = life_first[trace_fold_to*MFB_RECORD_W+:MFB_RECORD_W];
  wire fold_from_lower = !fold_to_valid || (fold_from_first < fold_to_first);
  wire fold_alias = trace_fold_valid && fold_from_valid && fold_to_valid;
  wire [MFB_RECORD_W-1:0] fold_keep = fold_from_lower ? fold_from_first : fold_to_first;
  wire [MFB_RECORD_W-1:0] fold_lose = fold_from_lower ? fold_to_first : fold_from_first;

  wire fate_life_valid = life_valid[trace_fate_index];
  wire [MFB_RECORD_W-1:0] fate_life = life_first[trace_fate_index*MFB_RECORD_W+:MFB_RECORD_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      life_valid <= {N{1'b0}};
      root_valid <= {N{1'b0}};
    end else if (trace_open_valid) begin
      life_valid <= {N{1'b0}};
      root_valid <= {N{1'b0}};
    end else begin
      if (trace_record_valid && !record_life_valid) begin
        life_valid[trace_record_index] <= 1'b1;
      end
      if (trace_fold_valid) begin
        life_valid[trace_fold_from] <= 1'b0;
        if (fold_from_valid) begin
          life_valid[trace_fold_to] <= 1'b1;
        end
      end
      if (trace_fate_valid) begin
        life_valid[trace_fate_index] <= 1'b0;
        if (trace_fate_carry && fate_life_valid) begin
          root_valid[trace_fate_slot] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (trace_record_valid && !record_life_valid) begin
      life_first[trace_record_index*MFB_RECORD_W+:MFB_RECORD_W] <= trace_record_addr;
    end
    if (trace_fold_valid && fold_from_valid) begin
      life_first[trace_fold_to*MFB_RECORD_W+:MFB_RECORD_W] <= fold_keep;
    end
    if (trace_fate_valid && trace_fate_carry) begin
      root_first[trace_fate_slot*MFB_RECORD_W+:MFB_RECORD_W] <= fate_life;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_dropped <= {MFB_RECORD{1'b0}};
    end else begin
      for (word = 0; word < MFB_RECORD; word = word + 1) begin
        if (trace_open_valid) begin
          word_dropped[word] <= 1'b0;
        end else if (trace_record_valid && (trace_record_addr == word[MFB_RECORD_W-1:0])) begin
          word_dropped[word] <= 1'b0;
        end else if (trace_drop_valid && (trace_drop_addr == word[MFB_RECORD_W-1:0])) begin
          word_dropped[word] <= 1'b1;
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

  // Member log and owner forest
  reg [CW-1:0] copy_read;
  reg [MFB_RECORD_W-1:0] copy_addr_q;
  reg copy_pending;
  reg copy_resolve;
  reg [MFB_RECORD_W-1:0] resolve_addr;
  reg resolve_root;
  reg resolve_hit;
  reg [MFB_OPEN_W-1:0] resolve_slot;
  reg resolve_dropped;
  reg [MFB_LOG_W-1:0] resolve_word;
  reg [CW-1:0] copy_write;
  wire [MFB_LOG_W-1:0] log_rdata;
  wire [MFB_RECORD_W-1:0] owner_rdata;
  wire [FATE_W-1:0] fate_rdata;

  // A word is resolved over two clocks after its read: its owner's fate is read in the first and
  // its own fate written in the second, so words are issued every other clock and the next word
  // always reads a fate that is already written.
  wire copy_issue = trace_copy && carried_any && !copy_pending && (copy_read != trace_record_count);
  wire [MFB_RECORD_W-1:0] copy_addr = copy_read[MFB_RECORD_W-1:0];

  assign trace_copy_done = trace_copy && (!carried_any ||
      (!copy_issue && !copy_pending && !copy_resolve));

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

  // Owner of each word: its own address for a root, else a lower first address. Log writes and
  // folds never come in the same clock, so one port takes both. The write is registered first,
  // because the fold's name lookup and compare in front of the RAM's address missed the clock.
  reg owner_write;
  reg [MFB_RECORD_W-1:0] owner_addr;
  reg [MFB_RECORD_W-1:0] owner_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_write <= 1'b0;
    end else begin
      owner_write <= trace_record_valid || fold_alias;
    end
  end

  always @(posedge clk) begin
    owner_addr <= trace_record_valid ? trace_record_addr : fold_lose;
    owner_data <= trace_record_valid ? record_life : fold_keep;
  end

  mfb_ram_sp #(
      .WIDTH (MFB_RECORD_W),
      .DEPTH (MFB_RECORD),
      .ADDR_W(MFB_RECORD_W)
  ) u_owner (
      .clk      (clk),
      .ram_en   (owner_write || copy_issue),
      .ram_we   (owner_write),
      .ram_addr (owner_write ? owner_addr : copy_addr),
      .ram_wdata(owner_data),
      .ram_rdata(owner_rdata)
  );

  // carried root lookup
  reg [N-1:0] root_match;
  reg [MFB_OPEN_W-1:0] root_slot;
  integer slot;

  always @(*) begin
    root_slot = {MFB_OPEN_W{1'b0}};
    for (slot = 0; slot < N; slot = slot + 1) begin
      root_match[slot] = root_valid[slot] &&
          (root_first[slot*MFB_RECORD_W+:MFB_RECORD_W] == copy_addr_q);
      root_slot = root_slot | ({MFB_OPEN_W{root_match[slot]}} & slot[MFB_OPEN_W-1:0]);
    end
  end

  // Fate of every word of the pass: carried flag and carry slot
  wire [FATE_W-1:0] resolve_fate = resolve_root ? {resolve_slot, resolve_hit} : fate_rdata;
  wire copy_keep = resolve_fate[0] && !resolve_dropped;
  wire [MFB_OPEN_W-1:0] copy_slot = resolve_fate[1+:MFB_OPEN_W];

  mfb_ram_sp #(
      .WIDTH (FATE_W),
      .DEPTH (MFB_RECORD),
      .ADDR_W(MFB_RECORD_W)
  ) u_fate (
      .clk      (clk),
      .ram_en   (copy_pending || copy_resolve),
      .ram_we   (copy_resolve),
      .ram_addr (copy_resolve ? resolve_addr : owner_rdata),
      .ram_wdata(resolve_fate),
      .ram_rdata(fate_rdata)
  );

  // Trace regions, one per beam
  reg [CW-1:0] region_count[0:MFB_BEAMS-1];
  reg [CW-1:0] read_next;
  reg [CW-1:0] read_count;
  reg read_pending;
  reg look_valid;
  reg [MFB_TRACE_W-1:0] look;
  wire [MFB_TRACE_W-1:0] region_rdata;
  wire region_write = copy_resolve && copy_keep;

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
      .ram_wdata({copy_slot, resolve_word}),
      .ram_rdata(region_rdata)
  );

  integer beam;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_slot <= {BEAM_ADDR_W{1'b0}};
      carried_any <= 1'b0;
      copy_read <= {CW{1'b0}};
      copy_pending <= 1'b0;
      copy_resolve <= 1'b0;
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
      copy_resolve <= copy_pending;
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
      copy_addr_q <= copy_addr;
    end
    if (copy_pending) begin
      resolve_addr <= copy_addr_q;
      resolve_root <= owner_rdata == copy_addr_q;
      resolve_hit <= |root_match;
      resolve_slot <= root_slot;
      resolve_dropped <= word_dropped[copy_addr_q];
      resolve_word <= log_rdata;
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

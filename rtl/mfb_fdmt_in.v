// Spectrum framing, per-beam continuity, channel mask and the input FIFO in front of the tree.
//
// A header beat is decided one clock after it is taken, against its beam's state, the FIFO room
// and the mask swap, and an admitted spectrum gets a FIFO slot of one whole spectrum. Data beats
// follow one clock behind and are written masked, and a short spectrum is closed with its beat
// count so that its missing beats read out as the fill value. The read side moves beats of
// complete slots through a two-beat buffer and hands the tree one channel a clock. There is one
// slot more than beams, because a spectrum ended by the next header is complete only at that
// header and keeps its slot while the next index's spectra arrive.
module mfb_fdmt_in (
    clk,
    rst_n,
    s_axis_spec_tdata,
    s_axis_spec_tuser,
    s_axis_spec_tvalid,
    s_axis_spec_tready,
    s_axis_spec_tlast,
    regs_enable,
    regs_active_beams,
    regs_fill,
    regs_mask_we,
    regs_mask_waddr,
    regs_mask_wdata,
    regs_mask_wstrb,
    regs_mask_re,
    regs_mask_raddr,
    regs_mask_swap,
    in_mask_rdata,
    in_mask_bank,
    in_swap_pending,
    in_swap_valid,
    in_swap_index,
    in_ch_valid,
    in_ch_ready,
    in_ch_value,
    in_ch_first,
    in_ch_last,
    in_spec_beam,
    in_spec_index,
    in_spec_restart,
    in_new_valid,
    in_new_beam,
    in_new_index,
    in_new_restart,
    in_cnt_spectra,
    in_cnt_restart,
    in_cnt_gap,
    in_cnt_short,
    in_cnt_long,
    in_cnt_range,
    in_cnt_discard,
    in_cnt_overflow,
    in_idle
);

  `include "mfb_fdmt_defs.vh"

  localparam BW = FDMT_BEAM_W;
  localparam IW = FDMT_INDEX_W;
  localparam VW = FDMT_VALUE_W;
  localparam BEATS = FDMT_SPEC_BEATS;
  localparam BEAT_W = $clog2(BEATS);
  localparam COUNT_W = BEAT_W + 1;
  localparam SLOTS = FDMT_BEAMS + 1;
  localparam SLOT_W = $clog2(SLOTS);
  localparam USED_W = $clog2(SLOTS + 1);
  localparam MAIN_ADDR_W = BW + BEAT_W;
  localparam TW = FDMT_BLOCK_W;
  localparam BLOCK_LOW_W = (IW - TW) / 2;
  localparam MASK_WORD_W = (FDMT_MASK_WORDS > 1) ? $clog2(FDMT_MASK_WORDS) : 1;
  localparam LAST_BEAT_NUM = BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_NUM[BEAT_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = BEATS[COUNT_W-1:0];
  localparam [USED_W-1:0] ALL_SLOTS = SLOTS;
  localparam LAST_SLOT_NUM = SLOTS - 1;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_NUM[SLOT_W-1:0];
  localparam [3:0] BEAMS_BUILT = FDMT_BEAMS;

  localparam [1:0] RX_IDLE = 2'd0;
  localparam [1:0] RX_DATA = 2'd1;
  localparam [1:0] RX_FULL = 2'd2;
  localparam [1:0] RX_DROP = 2'd3;

  input wire clk;
  input wire rst_n;

  // Spectrum stream
  input wire [63:0] s_axis_spec_tdata;
  // Only the header mark, beam and restart flag of tuser carry meaning
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [15:0] s_axis_spec_tuser;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axis_spec_tvalid;
  output wire s_axis_spec_tready;
  input wire s_axis_spec_tlast;

  // Configuration
  input wire regs_enable;
  input wire [FDMT_ACTIVE_BEAMS_W-1:0] regs_active_beams;
  input wire [VW-1:0] regs_fill;

  // Mask window and swap
  input wire regs_mask_we;
  input wire [MASK_WORD_W-1:0] regs_mask_waddr;
  input wire [31:0] regs_mask_wdata;
  input wire [3:0] regs_mask_wstrb;
  input wire regs_mask_re;
  input wire [MASK_WORD_W-1:0] regs_mask_raddr;
  input wire regs_mask_swap;
  output reg [31:0] in_mask_rdata;
  output reg in_mask_bank;
  output reg in_swap_pending;
  output reg in_swap_valid;
  output reg [IW-1:0] in_swap_index;

  // Channels to the tree
  output wire in_ch_valid;
  input wire in_ch_ready;
  output wire [VW-1:0] in_ch_value;
  output wire in_ch_first;
  output wire in_ch_last;
  output wire [BW-1:0] in_spec_beam;
  output wire [IW-1:0] in_spec_index;
  output wire in_spec_restart;

  // Admitted spectra
  output reg in_new_valid;
  output reg [BW-1:0] in_new_beam;
  output reg [IW-1:0] in_new_index;
  output reg in_new_restart;

  // Counter events
  output reg in_cnt_spectra;
  output reg in_cnt_restart;
  output reg in_cnt_gap;
  output reg in_cnt_short;
  output reg in_cnt_long;
  output reg in_cnt_range;
  output reg in_cnt_discard;
  output reg in_cnt_overflow;
  output wire in_idle;

  // The stream is ready whenever the unit is out of reset. The unit's reset is released by the
  // top's synchronizer two edges after the block's, which keeps the first two edges closed.
  assign s_axis_spec_tready = rst_n;

  wire take = s_axis_spec_tvalid && rst_n;
  wire take_header = take && s_axis_spec_tuser[FDMT_IH_HEADER_BIT];
  wire take_data = take && !s_axis_spec_tuser[FDMT_IH_HEADER_BIT];

  wire [FDMT_IH_BEAM_W-1:0] bus_beam = s_axis_spec_tuser[FDMT_IH_BEAM_LSB+:FDMT_IH_BEAM_W];
  wire bus_in_range = ({1'b0, bus_beam} < regs_active_beams) && ({1'b0, bus_beam} < BEAMS_BUILT);

  // Framing
  reg [1:0] rx_state;
  reg [BEAT_W-1:0] rx_beat;

  wire beat_now = take_data && (rx_state == RX_DATA);
  wire beat_end_now = beat_now && (s_axis_spec_tlast || (rx_beat == LAST_BEAT));
  wire extra_now = take_data && (rx_state == RX_FULL);
  wire stray_now = take_data && (rx_state == RX_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_state <= RX_IDLE;
      rx_beat  <= {BEAT_W{1'b0}};
    end else if (take_header) begin
      rx_state <= RX_DATA;
      rx_beat  <= {BEAT_W{1'b0}};
    end else if (take_data) begin
      case (rx_state)
        RX_DATA: begin
          rx_beat <= rx_beat + 1'b1;
          if (s_axis_spec_tlast) begin
            rx_state <= RX_IDLE;
          end else if (rx_beat == LAST_BEAT) begin
            rx_state <= RX_FULL;
          end
        end
        default: rx_state <= RX_DROP;
      endcase
    end
  end

  // Captured header
  reg hdr_valid_s1;
  reg hdr_in_range_s1;
  reg hdr_flag_s1;
  reg [BW-1:0] hdr_beam_s1;
  reg [IW-1:0] hdr_index_s1;
  reg [BLOCK_LOW_W-1:0] hdr_block_low_s1;
  reg hdr_block_carry_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_s1 <= 1'b0;
    end else begin
      hdr_valid_s1 <= take_header;
    end
  end

  always @(posedge clk) begin
    if (take_header) begin
      hdr_in_range_s1 <= bus_in_range;
      hdr_flag_s1 <= s_axis_spec_tuser[FDMT_IH_RESTART_BIT];
      hdr_beam_s1 <= bus_beam[BW-1:0];
      hdr_index_s1 <= s_axis_spec_tdata;
      hdr_block_low_s1 <= s_axis_spec_tdata[TW+:BLOCK_LOW_W] + 1'b1;
      hdr_block_carry_s1 <= &s_axis_spec_tdata[TW+:BLOCK_LOW_W];
    end
  end

  // Captured data beat, with the mask bits of both banks
  reg [FDMT_CHANNELS-1:0] mask_zero;
  reg [FDMT_CHANNELS-1:0] mask_one;
  reg beat_valid_s1;
  reg beat_end_s1;
  reg extra_s1;
  reg stray_s1;
  reg [BEAT_W-1:0] beat_index_s1;
  reg [63:0] beat_data_s1;
  reg [7:0] beat_mask_zero_s1;
  reg [7:0] beat_mask_one_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
      beat_end_s1 <= 1'b0;
      extra_s1 <= 1'b0;
      stray_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= beat_now;
      beat_end_s1 <= beat_end_now;
      extra_s1 <= extra_now;
      stray_s1 <= stray_now;
    end
  end

  always @(posedge clk) begin
    if (beat_now) begin
      beat_index_s1 <= rx_beat;
      beat_data_s1 <= s_axis_spec_tdata;
      beat_mask_zero_s1 <= mask_zero[rx_beat*8+:8];
      beat_mask_one_s1 <= mask_one[rx_beat*8+:8];
    end
  end

  // Beam state
  reg [BEAMS_BUILT-1:0] beam_live;
  reg [BEAMS_BUILT-1:0] beam_lost;
  reg [IW-1:0] beam_newest[0:FDMT_BEAMS-1];

  // An index one above another is found from their difference bits, without a carry chain
  function successor;
    input [IW-1:0] lower;
    input [IW-1:0] upper;
    reg [IW:0] diff;
    integer bit_index;
    begin
      diff = {1'b0, lower ^ upper};
      successor = diff[0];
      for (bit_index = 0; bit_index < IW; bit_index = bit_index + 1) begin
        if (diff[bit_index] && (lower[bit_index] != diff[bit_index+1])) begin
          successor = 1'b0;
        end
        if ((bit_index > 0) && diff[bit_index] && !diff[bit_index-1]) begin
          successor = 1'b0;
        end
      end
    end
  endfunction

  // FIFO slots, taken in ring order
  function [SLOT_W-1:0] next_slot;
    input [SLOT_W-1:0] current;
    begin
      next_slot = (current == LAST_SLOT) ? {SLOT_W{1'b0}} : current + 1'b1;
    end
  endfunction

  reg [USED_W-1:0] used;
  reg [SLOT_W-1:0] alloc_slot;
  reg [SLOT_W-1:0] free_slot;
  reg [SLOT_W-1:0] fetch_slot;
  reg [SLOTS-1:0] slot_complete;

  // Header decision
  wire cur_live = beam_live[hdr_beam_s1];
  wire cur_lost = beam_lost[hdr_beam_s1];
  wire cur_follows = successor(beam_newest[hdr_beam_s1], hdr_index_s1);
  wire room = (used != ALL_SLOTS);

  wire hdr_discard = hdr_valid_s1 && !regs_enable;
  wire hdr_range = hdr_valid_s1 && regs_enable && !hdr_in_range_s1;
  wire hdr_overflow = hdr_valid_s1 && regs_enable && hdr_in_range_s1 && !room;
  wire admit = hdr_valid_s1 && regs_enable && hdr_in_range_s1 && room;
  wire admit_restart = admit && (!cur_live || hdr_flag_s1 || cur_lost || !cur_follows);
  wire admit_gap = admit && cur_live && !cur_follows;

  integer beam;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_live <= {BEAMS_BUILT{1'b0}};
      beam_lost <= {BEAMS_BUILT{1'b0}};
      for (beam = 0; beam < FDMT_BEAMS; beam = beam + 1) begin
        beam_newest[beam] <= {IW{1'b0}};
      end
    end else if (!regs_enable) begin
      beam_live <= {BEAMS_BUILT{1'b0}};
      beam_lost <= {BEAMS_BUILT{1'b0}};
    end else if (admit) begin
      beam_live[hdr_beam_s1]   <= 1'b1;
      beam_lost[hdr_beam_s1]   <= 1'b0;
      beam_newest[hdr_beam_s1] <= hdr_index_s1;
    end else if (hdr_overflow) begin
      beam_lost[hdr_beam_s1] <= 1'b1;
    end
  end

  // Mask swap
  // A request takes effect at once while the block is disabled or before the first spectrum since
  // the enable. Otherwise it fixes the first block boundary above the newest admitted index, from
  // the spectra admitted before its clock, and a spectrum admitted in its own clock already counts
  // as admitted after it.
  reg any_admitted;
  reg [IW-TW-1:0] boundary_q;
  reg [IW-1:0] swap_at;

  // The block number above the header's is formed in halves, the low half as the header arrives,
  // because a 55-bit increment in the decision clock left little of the clock.
  wire [IW-TW-1:0] hdr_block_next = {
    hdr_index_s1[IW-1:TW+BLOCK_LOW_W] + {{(IW - TW - BLOCK_LOW_W - 1) {1'b0}}, hdr_block_carry_s1},
    hdr_block_low_s1
  };

  wire swap_request = regs_mask_swap && !in_swap_pending;
  wire swap_at_once = swap_request && (!regs_enable || !any_admitted);
  wire swap_fixes = swap_request && !swap_at_once;
  wire [IW-1:0] swap_at_request = any_admitted ? {boundary_q, {TW{1'b0}}} : {IW{1'b0}};
  wire [IW-1:0] swap_at_now = in_swap_pending ? swap_at : swap_at_request;
  wire swap_lands = admit && (in_swap_pending || swap_fixes) && (hdr_index_s1 >= swap_at_now);
  wire swap_new_bank = swap_lands || (admit && swap_at_once);
  wire swap_flip = swap_at_once || swap_lands || (in_swap_pending && !regs_enable);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_admitted <= 1'b0;
      boundary_q <= {(IW - TW) {1'b0}};
      swap_at <= {IW{1'b0}};
      in_mask_bank <= 1'b0;
      in_swap_pending <= 1'b0;
      in_swap_valid <= 1'b0;
      in_swap_index <= {IW{1'b0}};
    end else begin
      if (!regs_enable) begin
        any_admitted <= 1'b0;
      end else if (admit) begin
        any_admitted <= 1'b1;
        boundary_q   <= hdr_block_next;
      end

      in_swap_valid <= swap_fixes;
      if (swap_fixes) begin
        swap_at <= swap_at_request;
        in_swap_index <= swap_at_request;
      end
      if (swap_flip) begin
        in_mask_bank <= !in_mask_bank;
        in_swap_pending <= 1'b0;
      end else if (swap_fixes) begin
        in_swap_pending <= 1'b1;
      end
    end
  end

  // Mask banks, written byte by byte and read on the inactive side, and clear after reset
  integer lane_byte;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_zero <= {FDMT_CHANNELS{1'b0}};
      mask_one  <= {FDMT_CHANNELS{1'b0}};
    end else if (regs_mask_we) begin
      for (lane_byte = 0; lane_byte < 4; lane_byte = lane_byte + 1) begin
        if (regs_mask_wstrb[lane_byte] && in_mask_bank) begin
          mask_zero[regs_mask_waddr*32+lane_byte*8+:8] <= regs_mask_wdata[lane_byte*8+:8];
        end
        if (regs_mask_wstrb[lane_byte] && !in_mask_bank) begin
          mask_one[regs_mask_waddr*32+lane_byte*8+:8] <= regs_mask_wdata[lane_byte*8+:8];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (regs_mask_re) begin
      in_mask_rdata <= in_mask_bank ? mask_zero[regs_mask_raddr*32+:32] :
          mask_one[regs_mask_raddr*32+:32];
    end
  end

  // Spectrum being received
  reg rx_open;
  reg rx_admitted;
  reg rx_discarding;
  reg rx_bank;
  reg [SLOT_W-1:0] rx_slot;
  reg [COUNT_W-1:0] rx_count;

  wire beat_write = beat_valid_s1 && rx_open && regs_enable;
  wire close_beat = beat_write && beat_end_s1;
  wire close_cut = rx_open && (hdr_valid_s1 || !regs_enable);
  wire close = close_beat || close_cut;
  wire [COUNT_W-1:0] close_count = close_beat ? {1'b0, beat_index_s1} + 1'b1 : rx_count;
  wire close_short = close && (close_count != FULL_COUNT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_open <= 1'b0;
      rx_admitted <= 1'b0;
      rx_discarding <= 1'b0;
      rx_bank <= 1'b0;
      rx_slot <= {SLOT_W{1'b0}};
      rx_count <= {COUNT_W{1'b0}};
    end else begin
      if (hdr_valid_s1) begin
        rx_admitted   <= admit;
        rx_discarding <= !admit;
      end
      if (admit) begin
        rx_open  <= 1'b1;
        rx_bank  <= swap_new_bank ? !in_mask_bank : in_mask_bank;
        rx_slot  <= alloc_slot;
        rx_count <= {COUNT_W{1'b0}};
      end else if (close) begin
        rx_open <= 1'b0;
      end else if (beat_write) begin
        rx_count <= rx_count + 1'b1;
      end
    end
  end

  // Slot descriptors
  reg [BW-1:0] desc_beam[0:SLOTS-1];
  reg [IW-1:0] desc_index[0:SLOTS-1];
  reg desc_restart[0:SLOTS-1];
  reg [COUNT_W-1:0] desc_count[0:SLOTS-1];

  always @(posedge clk) begin
    if (admit) begin
      desc_beam[alloc_slot] <= hdr_beam_s1;
      desc_index[alloc_slot] <= hdr_index_s1;
      desc_restart[alloc_slot] <= admit_restart;
    end
    if (close) begin
      desc_count[rx_slot] <= close_count;
    end
  end

  // Slot state at the fetch and free pointers
  // The slot count is not a power of two, so a read picks among the slots by number and never
  // indexes past the last one.
  reg fetch_complete;
  reg [COUNT_W-1:0] fetch_count;
  reg [BW-1:0] free_beam;
  reg [IW-1:0] free_index;
  reg free_restart;

  integer entry;
  always @(*) begin
    fetch_complete = 1'b0;
    fetch_count = desc_count[0];
    free_beam = desc_beam[0];
    free_index = desc_index[0];
    free_restart = desc_restart[0];
    for (entry = 0; entry < SLOTS; entry = entry + 1) begin
      if (fetch_slot == entry[SLOT_W-1:0]) begin
        fetch_complete = slot_complete[entry];
        fetch_count = desc_count[entry];
      end
      if (free_slot == entry[SLOT_W-1:0]) begin
        free_beam = desc_beam[entry];
        free_index = desc_index[entry];
        free_restart = desc_restart[entry];
      end
    end
  end

  // Masked beat into the FIFO
  wire [7:0] beat_mask = rx_bank ? beat_mask_one_s1 : beat_mask_zero_s1;
  reg [63:0] beat_masked;

  integer lane;
  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      beat_masked[lane*8+:8] = beat_mask[lane] ? regs_fill : beat_data_s1[lane*8+:8];
    end
  end

  // Read side: fetch beats of complete slots into a two-beat buffer
  reg [BEAT_W-1:0] fetch_beat;
  reg fetch_s1;
  reg fetch_fill_s1;
  reg fetch_first_s1;
  reg fetch_last_s1;
  reg [1:0] buf_count;
  reg buf_head;
  reg buf_tail;
  reg [63:0] buf_data[0:1];
  reg buf_fill[0:1];
  reg buf_first[0:1];
  reg buf_last[0:1];
  reg [2:0] lane_index;

  wire [63:0] main_rdata;
  wire [63:0] spare_rdata;
  reg fetch_spare_s1;
  wire fetch_go = fetch_complete && ({1'b0, fetch_s1} + buf_count < 2'd2);
  wire fetch_fill = {1'b0, fetch_beat} >= fetch_count;
  wire fetch_read = fetch_go && !fetch_fill;
  wire fetch_spare = (fetch_slot == LAST_SLOT);
  wire rx_spare = (rx_slot == LAST_SLOT);
  wire fetch_end = fetch_go && (fetch_beat == LAST_BEAT);
  wire lane_take = in_ch_valid && in_ch_ready;
  wire buf_pop = lane_take && (lane_index == 3'd7);
  wire spec_free = lane_take && in_ch_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= {USED_W{1'b0}};
      alloc_slot <= {SLOT_W{1'b0}};
      free_slot <= {SLOT_W{1'b0}};
      slot_complete <= {SLOTS{1'b0}};
      fetch_slot <= {SLOT_W{1'b0}};
      fetch_beat <= {BEAT_W{1'b0}};
      fetch_s1 <= 1'b0;
      fetch_fill_s1 <= 1'b0;
      fetch_first_s1 <= 1'b0;
      fetch_last_s1 <= 1'b0;
      buf_count <= 2'd0;
      buf_head <= 1'b0;
      buf_tail <= 1'b0;
      lane_index <= 3'd0;
    end else begin
      used <= used + {{(USED_W - 1) {1'b0}}, admit} - {{(USED_W - 1) {1'b0}}, spec_free};
      if (admit) begin
        alloc_slot <= next_slot(alloc_slot);
      end
      if (close) begin
        slot_complete[rx_slot] <= 1'b1;
      end
      if (spec_free) begin
        slot_complete[free_slot] <= 1'b0;
        free_slot <= next_slot(free_slot);
      end

      fetch_s1 <= fetch_go;
      if (fetch_go) begin
        fetch_fill_s1  <= fetch_fill;
        fetch_first_s1 <= (fetch_beat == {BEAT_W{1'b0}});
        fetch_last_s1  <= fetch_end;
        fetch_beat     <= fetch_beat + 1'b1;
      end
      if (fetch_end) begin
        fetch_slot <= next_slot(fetch_slot);
      end

      if (fetch_s1) begin
        buf_tail <= !buf_tail;
      end
      if (buf_pop) begin
        buf_head <= !buf_head;
      end
      buf_count <= buf_count + {1'b0, fetch_s1} - {1'b0, buf_pop};
      if (lane_take) begin
        lane_index <= lane_index + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fetch_read) begin
      fetch_spare_s1 <= fetch_spare;
    end
  end

  always @(posedge clk) begin
    if (fetch_s1) begin
      buf_data[buf_tail]  <= fetch_spare_s1 ? spare_rdata : main_rdata;
      buf_fill[buf_tail]  <= fetch_fill_s1;
      buf_first[buf_tail] <= fetch_first_s1;
      buf_last[buf_tail]  <= fetch_last_s1;
    end
  end

  // FIFO RAMs
  // The last slot has a RAM of its own, so that each RAM is a power of two deep and no read
  // passes its end. The slots below it take one each of the FDMT_BEAMS slots of the main RAM.
  mfb_ram_1r1w #(
      .WIDTH (64),
      .DEPTH (FDMT_BEAMS * BEATS),
      .ADDR_W(MAIN_ADDR_W)
  ) u_fifo_ram (
      .clk      (clk),
      .ram_we   (beat_write && !rx_spare),
      .ram_waddr({rx_slot[BW-1:0], beat_index_s1}),
      .ram_wdata(beat_masked),
      .ram_re   (fetch_read && !fetch_spare),
      .ram_raddr({fetch_slot[BW-1:0], fetch_beat}),
      .ram_rdata(main_rdata)
  );

  mfb_ram_1r1w #(
      .WIDTH (64),
      .DEPTH (BEATS),
      .ADDR_W(BEAT_W)
  ) u_spare_ram (
      .clk      (clk),
      .ram_we   (beat_write && rx_spare),
      .ram_waddr(beat_index_s1),
      .ram_wdata(beat_masked),
      .ram_re   (fetch_read && fetch_spare),
      .ram_raddr(fetch_beat),
      .ram_rdata(spare_rdata)
  );

  wire [63:0] head_data = buf_data[buf_head];

  assign in_ch_valid = (buf_count != 2'd0);
  assign in_ch_value = buf_fill[buf_head] ? regs_fill : head_data[lane_index*8+:8];
  assign in_ch_first = buf_first[buf_head] && (lane_index == 3'd0);
  assign in_ch_last = buf_last[buf_head] && (lane_index == 3'd7);
  assign in_spec_beam = free_beam;
  assign in_spec_index = free_index;
  assign in_spec_restart = free_restart;

  // Events for the corner turn, the second stage and the counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_new_valid <= 1'b0;
      in_new_beam <= {BW{1'b0}};
      in_new_index <= {IW{1'b0}};
      in_new_restart <= 1'b0;
      in_cnt_spectra <= 1'b0;
      in_cnt_restart <= 1'b0;
      in_cnt_gap <= 1'b0;
      in_cnt_short <= 1'b0;
      in_cnt_long <= 1'b0;
      in_cnt_range <= 1'b0;
      in_cnt_discard <= 1'b0;
      in_cnt_overflow <= 1'b0;
    end else begin
      in_new_valid <= admit;
      if (admit) begin
        in_new_beam <= hdr_beam_s1;
        in_new_index <= hdr_index_s1;
        in_new_restart <= admit_restart;
      end
      in_cnt_spectra <= admit;
      in_cnt_restart <= admit_restart;
      in_cnt_gap <= admit_gap;
      in_cnt_short <= close_short;
      in_cnt_long <= regs_enable && ((extra_s1 && rx_admitted) || (stray_s1 && !rx_discarding));
      in_cnt_range <= hdr_range;
      in_cnt_discard <= hdr_discard;
      in_cnt_overflow <= hdr_overflow;
    end
  end

  assign in_idle = (used == {USED_W{1'b0}}) && !hdr_valid_s1 && !in_new_valid;

endmodule

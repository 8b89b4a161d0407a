// Voltage packet framing, per-beam frame state and the store-and-forward packet FIFO.
//
// A header beat is captured at the edge that accepts it and checked against its beam's frame
// state in the next clock, so the beam state and the keep decision register one edge later. Data
// beats pass through one register and are written to the FIFO only for a kept packet, whose two
// places are allocated at the header and freed when the last beat is read out or the packet ends
// short. Complete packets are offered to the writer as a descriptor and a stream of data beats.
module mfb_vrb_in (
    clk,
    rst_n,
    s_axis_volt_tdata,
    s_axis_volt_tuser,
    s_axis_volt_tvalid,
    s_axis_volt_tready,
    regs_enable,
    regs_start,
    in_beam_live,
    in_beam_newest,
    in_beam_closed,
    in_beam_start,
    in_beam_restarts,
    in_beam_prev,
    in_beam_span,
    in_hdr_fresh,
    in_acc_valid,
    in_acc_beam,
    in_acc_fresh,
    in_acc_shift,
    in_acc_keep,
    in_acc_class,
    in_drop_valid,
    in_drop_beam,
    in_drop_class,
    in_pkt_valid,
    wr_pkt_ready,
    in_pkt_beam,
    in_pkt_channel,
    in_pkt_frame,
    in_pkt_restarts,
    in_pkt_class,
    in_pkt_span,
    in_beat_valid,
    wr_beat_ready,
    in_beat_data,
    in_beat_last,
    in_cnt_framing,
    in_cnt_room,
    in_cnt_late,
    in_cnt_gap,
    in_cnt_idle,
    in_busy
);

  `include "mfb_vrb_defs.vh"

  localparam FW = VRB_FRAME_W;
  localparam BW = VRB_BEAM_W;
  localparam CW = VRB_CHANNEL_W;
  localparam RW = VRB_RESTARTS_W;
  localparam D = VRB_DATA_BEATS;
  localparam IDX_W = $clog2(D);
  localparam LOW_W = FW / 2;
  localparam ADDR_W = IDX_W + 1;
  localparam [IDX_W-1:0] LAST_INDEX = {IDX_W{1'b1}};

  localparam [1:0] RX_IDLE = 2'd0;
  localparam [1:0] RX_DATA = 2'd1;
  localparam [1:0] RX_STRAY = 2'd2;

  localparam [1:0] SHIFT_NONE = 2'd0;
  localparam [1:0] SHIFT_ONE = 2'd1;
  localparam [1:0] SHIFT_MORE = 2'd2;

  input wire clk;
  input wire rst_n;

  // Header bits 127:89 carry nothing
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [127:0] s_axis_volt_tdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axis_volt_tuser;
  input wire s_axis_volt_tvalid;
  output wire s_axis_volt_tready;

  input wire regs_enable;
  input wire regs_start;

  output wire [VRB_BEAMS-1:0] in_beam_live;
  output wire [VRB_BEAMS*FW-1:0] in_beam_newest;
  output wire [VRB_BEAMS*FW-1:0] in_beam_closed;
  output wire [VRB_BEAMS*FW-1:0] in_beam_start;
  output wire [VRB_BEAMS*RW-1:0] in_beam_restarts;
  output wire [VRB_BEAMS*FW-1:0] in_beam_prev;
  output wire [VRB_BEAMS-1:0] in_beam_span;
  output wire [VRB_BEAMS-1:0] in_hdr_fresh;

  output reg in_acc_valid;
  output reg [BW-1:0] in_acc_beam;
  output reg in_acc_fresh;
  output reg [1:0] in_acc_shift;
  output reg in_acc_keep;
  output reg in_acc_class;

  output reg in_drop_valid;
  output reg [BW-1:0] in_drop_beam;
  output reg in_drop_class;

  output wire in_pkt_valid;
  input wire wr_pkt_ready;
  output wire [BW-1:0] in_pkt_beam;
  output wire [CW-1:0] in_pkt_channel;
  output wire [FW-1:0] in_pkt_frame;
  output wire [RW-1:0] in_pkt_restarts;
  output wire in_pkt_class;
  output wire in_pkt_span;

  output wire in_beat_valid;
  input wire wr_beat_ready;
  output wire [127:0] in_beat_data;
  output wire in_beat_last;

  output reg [1:0] in_cnt_framing;
  output reg in_cnt_room;
  output reg in_cnt_late;
  output reg in_cnt_gap;
  output reg in_cnt_idle;
  output wire in_busy;

  // Ports open two edges after reset
  reg [1:0] open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 2'b00;
    end else begin
      open_q <= {open_q[0], 1'b1};
    end
  end

  assign s_axis_volt_tready = open_q[1];

  wire take = s_axis_volt_tvalid && open_q[1];
  wire take_header = take && s_axis_volt_tuser;
  wire take_data = take && !s_axis_volt_tuser;

  // Header fields on the stream
  wire [VRB_PH_BEAM_W-1:0] bus_beam = s_axis_volt_tdata[VRB_PH_BEAM_LSB+:VRB_PH_BEAM_W];
  wire [VRB_PH_CHANNEL_W-1:0] bus_channel = s_axis_volt_tdata[VRB_PH_CHANNEL_LSB+:VRB_PH_CHANNEL_W];
  wire [VRB_INDEX_W-1:0] bus_index = s_axis_volt_tdata[VRB_PH_INDEX_LSB+:VRB_INDEX_W];
  wire [FW-1:0] bus_frame = bus_index[VRB_INDEX_W-1:VRB_SAMPLE_SHIFT];
  wire bus_well = (bus_beam < VRB_BEAMS) && (bus_channel < VRB_CHANNELS) &&
      (bus_index[VRB_SAMPLE_SHIFT-1:0] == {VRB_SAMPLE_SHIFT{1'b0}});

  // Framing
  reg [1:0] rx_state;
  reg [IDX_W-1:0] rx_index;
  reg rx_well;
  reg rx_kept;
  reg rx_slot;
  reg rx_class;
  reg [BW-1:0] rx_beam;

  wire short_now = take_header && (rx_state == RX_DATA);
  wire stray_now = take_data && (rx_state != RX_DATA) && (rx_state != RX_STRAY);
  wire last_now = take_data && (rx_state == RX_DATA) && (rx_index == LAST_INDEX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_state <= RX_IDLE;
      rx_index <= {IDX_W{1'b0}};
      rx_well  <= 1'b0;
    end else if (take_header) begin
      rx_state <= RX_DATA;
      rx_index <= {IDX_W{1'b0}};
      rx_well  <= bus_well;
    end else if (take_data) begin
      case (rx_state)
        RX_DATA: begin
          rx_index <= rx_index + 1'b1;
          if (rx_index == LAST_INDEX) begin
            rx_state <= RX_IDLE;
          end
        end
        default: rx_state <= RX_STRAY;
      endcase
    end
  end

  // Captured header
  reg hdr_valid_s1;
  reg hdr_well_s1;
  reg hdr_enable_s1;
  reg hdr_restart_s1;
  reg [BW-1:0] hdr_beam_s1;
  reg [CW-1:0] hdr_channel_s1;
  reg [FW-1:0] hdr_frame_s1;
  reg [LOW_W-1:0] hdr_dec_low_s1;
  reg hdr_dec_borrow_s1;
  reg [LOW_W-1:0] hdr_less_two_low_s1;
  reg hdr_less_two_borrow_s1;
  reg [FW-1:0] hdr_newest_s1;
  reg [RW-1:0] hdr_restarts_s1;
  reg [1:0] hdr_span_s1;
  reg hdr_live_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_s1 <= 1'b0;
    end else begin
      hdr_valid_s1 <= take_header;
    end
  end

  always @(posedge clk) begin
    if (take_header) begin
      hdr_well_s1 <= bus_well;
      hdr_enable_s1 <= regs_enable;
      hdr_restart_s1 <= s_axis_volt_tdata[VRB_PH_RESTART_BIT];
      hdr_beam_s1 <= bus_beam[BW-1:0];
      hdr_channel_s1 <= bus_channel[CW-1:0];
      hdr_frame_s1 <= bus_frame;
      hdr_dec_low_s1 <= bus_frame[LOW_W-1:0] - 1'b1;
      hdr_dec_borrow_s1 <= (bus_frame[LOW_W-1:0] == {LOW_W{1'b0}});
      hdr_less_two_low_s1 <= bus_frame[LOW_W:1] - 1'b1;
      hdr_less_two_borrow_s1 <= (bus_frame[LOW_W:1] == {LOW_W{1'b0}});
    end
  end

  // Frame state of every beam
  reg [FW-1:0] beam_newest[0:VRB_BEAMS-1];
  reg [FW-1:0] beam_closed[0:VRB_BEAMS-1];
  reg [FW-1:0] beam_prev[0:VRB_BEAMS-1];
  reg [FW-1:0] beam_start[0:VRB_BEAMS-1];
  reg [RW-1:0] beam_restarts[0:VRB_BEAMS-1];
  reg [1:0] beam_span[0:VRB_BEAMS-1];
  reg [VRB_BEAMS-1:0] beam_live;

  // Header against its beam, whose state was captured with the header
  wire [FW-1:0] cur_newest = hdr_newest_s1;
  wire [RW-1:0] cur_restarts = hdr_restarts_s1;
  wire [1:0] cur_span = hdr_span_s1;
  wire cur_live = hdr_live_s1;

  // A frame one above another is found from their difference bits, without a carry chain. A
  // 60-bit increment formed as the header arrives missed the clock at the input port.
  function successor;
    input [FW-1:0] lower;
    input [FW-1:0] upper;
    reg [FW:0] diff;
    integer bit_index;
    begin
      diff = {1'b0, lower ^ upper};
      successor = diff[0];
      for (bit_index = 0; bit_index < FW; bit_index = bit_index + 1) begin
        if (diff[bit_index] && (lower[bit_index] != diff[bit_index+1])) begin
          successor = 1'b0;
        end
        if ((bit_index > 0) && diff[bit_index] && !diff[bit_index-1]) begin
          successor = 1'b0;
        end
      end
    end
  endfunction

  // The frame less one and less two are formed in halves, the low half as the header arrives
  wire [FW-1:0] frame_dec = {hdr_frame_s1[FW-1:LOW_W] - hdr_dec_borrow_s1, hdr_dec_low_s1};
  wire [FW-1:0] frame_less_two = {
    hdr_frame_s1[FW-1:LOW_W+1] - hdr_less_two_borrow_s1, hdr_less_two_low_s1, hdr_frame_s1[0]
  };

  // The magnitude compares are made in halves, which run side by side
  wire [FW-LOW_W-1:0] frame_high = hdr_frame_s1[FW-1:LOW_W];
  wire [FW-LOW_W-1:0] newest_high = cur_newest[FW-1:LOW_W];
  wire [LOW_W-1:0] frame_low = hdr_frame_s1[LOW_W-1:0];
  wire [LOW_W-1:0] newest_low = cur_newest[LOW_W-1:0];
  wire high_equal = frame_high == newest_high;
  wire frame_above = (frame_high > newest_high) || (high_equal && (frame_low > newest_low));
  wire frame_less = (frame_high < newest_high) || (high_equal && (frame_low < newest_low));
  wire frame_below = frame_less && !successor(hdr_frame_s1, cur_newest);
  wire frame_beyond = frame_above && !successor(cur_newest, hdr_frame_s1);
  wire frame_equal = high_equal && (frame_low == newest_low);

  wire hdr_idle = hdr_valid_s1 && hdr_well_s1 && !hdr_enable_s1;
  wire hdr_take = hdr_valid_s1 && hdr_well_s1 && hdr_enable_s1;
  wire hdr_fresh = hdr_take && (!cur_live || hdr_restart_s1);
  wire hdr_late = hdr_take && !hdr_fresh && frame_below;
  wire hdr_advance = hdr_take && !hdr_fresh && frame_above;
  wire hdr_gap = hdr_advance && frame_beyond;
  wire hdr_counted = hdr_take && !hdr_late;
  wire hdr_class = !hdr_fresh && !hdr_advance && !frame_equal;

  wire [1:0] span_next = hdr_fresh ? 2'd0 : hdr_gap ? 2'd2 :
      (hdr_advance && (cur_span != 2'd2)) ? cur_span + 1'b1 : cur_span;
  wire [RW-1:0] restarts_next = (cur_live ? cur_restarts : {RW{1'b0}}) + {{(RW - 1) {1'b0}}, hdr_restart_s1};

  // Packet FIFO places
  reg [1:0] slot_used;
  reg [1:0] slot_complete;
  reg [1:0] slot_taken;
  reg alloc_slot;
  reg read_slot;
  reg offer_slot;

  wire room = (slot_used != 2'b11);
  wire hdr_room_drop = hdr_counted && !room;
  // A packet ended short at the edge that would keep it is never allocated
  wire hdr_keep = hdr_counted && room && !short_now;
  wire drop_kept = short_now && rx_kept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_live <= {VRB_BEAMS{1'b0}};
    end else begin
      if (regs_start) begin
        beam_live <= {VRB_BEAMS{1'b0}};
      end
      if (hdr_fresh) begin
        beam_live[hdr_beam_s1] <= 1'b1;
      end
    end
  end

  integer beam;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (beam = 0; beam < VRB_BEAMS; beam = beam + 1) begin
        beam_newest[beam] <= {FW{1'b0}};
        beam_closed[beam] <= {{(FW - 1) {1'b1}}, 1'b0};
        beam_prev[beam] <= {FW{1'b1}};
        beam_start[beam] <= {FW{1'b0}};
        beam_restarts[beam] <= {RW{1'b0}};
        beam_span[beam] <= 2'd0;
      end
    end else if (hdr_fresh) begin
      beam_newest[hdr_beam_s1] <= hdr_frame_s1;
      beam_closed[hdr_beam_s1] <= frame_less_two;
      beam_prev[hdr_beam_s1] <= frame_dec;
      beam_start[hdr_beam_s1] <= hdr_frame_s1;
      beam_restarts[hdr_beam_s1] <= restarts_next;
      beam_span[hdr_beam_s1] <= span_next;
    end else if (hdr_advance) begin
      beam_newest[hdr_beam_s1] <= hdr_frame_s1;
      beam_closed[hdr_beam_s1] <= frame_less_two;
      beam_prev[hdr_beam_s1]   <= hdr_gap ? frame_dec : cur_newest;
      beam_span[hdr_beam_s1]   <= span_next;
    end
  end

  // Beam state captured with the header
  // The beam multiplexer is taken off the check clock. A header of the same beam in its check
  // clock moves the state at the capturing edge, so its new state is forwarded.
  wire [BW-1:0] bus_beam_index = bus_beam[BW-1:0];
  wire check_same_beam = hdr_valid_s1 && (hdr_beam_s1 == bus_beam_index);
  wire check_moves = hdr_fresh || hdr_advance;

  always @(posedge clk) begin
    if (take_header) begin
      hdr_newest_s1 <= (check_same_beam && check_moves) ? hdr_frame_s1 : beam_newest[bus_beam_index];
      hdr_span_s1 <= (check_same_beam && check_moves) ? span_next : beam_span[bus_beam_index];
      hdr_restarts_s1 <= (check_same_beam && hdr_fresh) ? restarts_next :
          beam_restarts[bus_beam_index];
      hdr_live_s1 <= (check_same_beam && hdr_fresh) || (!regs_start && beam_live[bus_beam_index]);
    end
  end

  genvar out_beam;
  generate
    for (out_beam = 0; out_beam < VRB_BEAMS; out_beam = out_beam + 1) begin : g_beam
      assign in_beam_newest[out_beam*FW+:FW] = beam_newest[out_beam];
      assign in_beam_closed[out_beam*FW+:FW] = beam_closed[out_beam];
      assign in_beam_prev[out_beam*FW+:FW] = beam_prev[out_beam];
      assign in_beam_start[out_beam*FW+:FW] = beam_start[out_beam];
      assign in_beam_restarts[out_beam*RW+:RW] = beam_restarts[out_beam];
      assign in_beam_span[out_beam] = (beam_span[out_beam] == 2'd2);
    end
  endgenerate

  assign in_beam_live = beam_live;

  // A fresh start takes effect at the edge that accepts its header, so the writer withdraws the
  // beam's landed frame a clock before the new frame state shows
  genvar fresh_beam;
  generate
    for (fresh_beam = 0; fresh_beam < VRB_BEAMS; fresh_beam = fresh_beam + 1) begin : g_fresh
      assign in_hdr_fresh[fresh_beam] = hdr_fresh && (hdr_beam_s1 == fresh_beam);
    end
  endgenerate

  // Events for the writer's landed frame and the counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_acc_valid <= 1'b0;
      in_acc_beam <= {BW{1'b0}};
      in_acc_fresh <= 1'b0;
      in_acc_shift <= SHIFT_NONE;
      in_acc_keep <= 1'b0;
      in_acc_class <= 1'b0;
      in_drop_valid <= 1'b0;
      in_drop_beam <= {BW{1'b0}};
      in_drop_class <= 1'b0;
      in_cnt_framing <= 2'd0;
      in_cnt_room <= 1'b0;
      in_cnt_late <= 1'b0;
      in_cnt_gap <= 1'b0;
      in_cnt_idle <= 1'b0;
    end else begin
      in_acc_valid <= hdr_counted;
      in_acc_beam <= hdr_beam_s1;
      in_acc_fresh <= hdr_fresh;
      in_acc_shift <= hdr_gap ? SHIFT_MORE : hdr_advance ? SHIFT_ONE : SHIFT_NONE;
      in_acc_keep <= hdr_keep;
      in_acc_class <= hdr_class;
      in_drop_valid <= drop_kept;
      in_drop_beam <= rx_beam;
      in_drop_class <= rx_class;
      in_cnt_framing <= {1'b0, short_now && rx_well} +
          {1'b0, (take_header && !bus_well) || stray_now};
      in_cnt_room <= hdr_room_drop;
      in_cnt_late <= hdr_late;
      in_cnt_gap <= hdr_gap;
      in_cnt_idle <= hdr_idle;
    end
  end

  // Packet being received
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_kept  <= 1'b0;
      rx_slot  <= 1'b0;
      rx_class <= 1'b0;
      rx_beam  <= {BW{1'b0}};
    end else if (take_header) begin
      rx_kept <= 1'b0;
    end else if (hdr_valid_s1) begin
      rx_kept  <= hdr_keep;
      rx_slot  <= alloc_slot;
      rx_class <= hdr_class;
      rx_beam  <= hdr_beam_s1;
    end
  end

  // Descriptors, one for each place
  reg [BW-1:0] desc_beam[0:1];
  reg [CW-1:0] desc_channel[0:1];
  reg [FW-1:0] desc_frame[0:1];
  reg [RW-1:0] desc_restarts[0:1];
  reg desc_class[0:1];
  reg desc_span[0:1];

  always @(posedge clk) begin
    if (hdr_keep) begin
      desc_beam[alloc_slot] <= hdr_beam_s1;
      desc_channel[alloc_slot] <= hdr_channel_s1;
      desc_frame[alloc_slot] <= hdr_frame_s1;
      desc_restarts[alloc_slot] <= restarts_next;
      desc_class[alloc_slot] <= hdr_class;
      desc_span[alloc_slot] <= (span_next == 2'd2);
    end
  end

  // Data beats, one clock behind the stream
  reg beat_valid_s1;
  reg [IDX_W-1:0] beat_index_s1;
  reg [127:0] beat_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= take_data && (rx_state == RX_DATA);
    end
  end

  always @(posedge clk) begin
    if (take_data) begin
      beat_index_s1 <= rx_index;
      beat_data_s1  <= s_axis_volt_tdata;
    end
  end

  // Read side
  reg [IDX_W-1:0] read_index;
  reg out_valid;
  reg out_last;

  wire read_go = slot_complete[read_slot] && (!out_valid || wr_beat_ready);
  wire read_done = read_go && (read_index == LAST_INDEX);
  wire offer_take = in_pkt_valid && wr_pkt_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used <= 2'b00;
      slot_complete <= 2'b00;
      slot_taken <= 2'b00;
      alloc_slot <= 1'b0;
      read_slot <= 1'b0;
      offer_slot <= 1'b0;
      read_index <= {IDX_W{1'b0}};
      out_valid <= 1'b0;
      out_last <= 1'b0;
    end else begin
      if (hdr_keep) begin
        slot_used[alloc_slot] <= 1'b1;
        alloc_slot <= !alloc_slot;
      end
      if (drop_kept) begin
        slot_used[rx_slot] <= 1'b0;
        alloc_slot <= rx_slot;
      end
      if (last_now && rx_kept) begin
        slot_complete[rx_slot] <= 1'b1;
      end
      if (offer_take) begin
        slot_taken[offer_slot] <= 1'b1;
        offer_slot <= !offer_slot;
      end
      if (read_go) begin
        read_index <= read_index + 1'b1;
        out_last   <= read_done;
      end
      if (read_done) begin
        slot_used[read_slot] <= 1'b0;
        slot_complete[read_slot] <= 1'b0;
        slot_taken[read_slot] <= 1'b0;
        read_slot <= !read_slot;
      end
      if (read_go) begin
        out_valid <= 1'b1;
      end else if (wr_beat_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  mfb_ram_1r1w #(
      .WIDTH (128),
      .DEPTH (2 * D),
      .ADDR_W(ADDR_W)
  ) u_packet_ram (
      .clk      (clk),
      .ram_we   (beat_valid_s1 && rx_kept),
      .ram_waddr({rx_slot, beat_index_s1}),
      .ram_wdata(beat_data_s1),
      .ram_re   (read_go),
      .ram_raddr({read_slot, read_index}),
      .ram_rdata(in_beat_data)
  );

  assign in_beat_valid = out_valid;
  assign in_beat_last = out_last;

  assign in_pkt_valid = slot_complete[offer_slot] && !slot_taken[offer_slot];
  assign in_pkt_beam = desc_beam[offer_slot];
  assign in_pkt_channel = desc_channel[offer_slot];
  assign in_pkt_frame = desc_frame[offer_slot];
  assign in_pkt_restarts = desc_restarts[offer_slot];
  assign in_pkt_class = desc_class[offer_slot];
  assign in_pkt_span = desc_span[offer_slot];

  assign in_busy = (slot_used != 2'b00) || hdr_valid_s1 || out_valid;

endmodule

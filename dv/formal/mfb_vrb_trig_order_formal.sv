// Every queued trigger gives one start item and one run of channel items, in queue order. With
// VRB_TRIG_ORDER defined the harness checks the counts and the order, by induction over lemmas
// that place every queued trigger in the design; without it, the item order and progress.
module mfb_vrb_trig_order_formal (
    input logic clk,
    input logic rst_n,
    input logic [63:0] s_axis_trig_tdata,
    input logic s_axis_trig_tlast,
    input logic s_axis_trig_tvalid,
    input logic regs_enable,
    input logic [23:0] regs_ratio,
    input logic [63:0] regs_offset,
    input logic [31:0] regs_pre,
    input logic [31:0] regs_post,
    input logic regs_delay_we,
    input logic regs_delay_re,
    input logic [3:0] regs_delay_addr,
    input logic [23:0] regs_delay_wdata,
    input logic rd_win_ready
);

`include "mfb_vrb_defs.vh"

  // Longest run of clocks in which the unit is busy and no item is taken, while the reader
  // never holds ready low for more than two clocks in a row
  localparam int STALL_BOUND = 32;
  localparam int OUTSTANDING = VRB_TRIG_DEPTH + 3;

  logic s_axis_trig_tready;
  logic trig_win_valid;
  logic trig_win_start;
  logic [127:0] trig_win_words;
  logic [VRB_CHANNEL_W-1:0] trig_win_channel;
  logic trig_win_last;
  logic trig_busy;

  mfb_vrb_trig dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_trig_tdata (s_axis_trig_tdata),
      .s_axis_trig_tlast (s_axis_trig_tlast),
      .s_axis_trig_tvalid(s_axis_trig_tvalid),
      .s_axis_trig_tready(s_axis_trig_tready),
      .regs_enable       (regs_enable),
      .regs_ratio        (regs_ratio),
      .regs_offset       (regs_offset),
      .regs_pre          (regs_pre),
      .regs_post         (regs_post),
      .regs_delay_we     (regs_delay_we),
      .regs_delay_re     (regs_delay_re),
      .regs_delay_addr   (regs_delay_addr),
      .regs_delay_wdata  (regs_delay_wdata),
      .trig_delay_rdata  (),
      .trig_win_valid    (trig_win_valid),
      .rd_win_ready      (rd_win_ready),
      .trig_win_start    (trig_win_start),
      .trig_win_words    (trig_win_words),
      .trig_win_ref      (),
      .trig_win_beam     (),
      .trig_win_channel  (trig_win_channel),
      .trig_win_frame    (),
      .trig_win_frames   (),
      .trig_win_cut      (),
      .trig_win_last     (trig_win_last),
      .trig_busy         (trig_busy),
      .trig_cnt_queued   (),
      .trig_cnt_drop     ()
  );

  // Reset once at the start
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb begin
    if (init) assume (!rst_n);
    else assume (rst_n);
  end

  // The registers reach the delay table only while the unit is idle
  always_comb assume (!(regs_delay_we || regs_delay_re) || !trig_busy);

  // The stream holds a beat until it is taken
  logic [63:0] held_data;
  logic held_last;
  logic held_valid;
  always_ff @(posedge clk) begin
    held_valid <= rst_n && s_axis_trig_tvalid && !s_axis_trig_tready;
    held_data  <= s_axis_trig_tdata;
    held_last  <= s_axis_trig_tlast;
  end
  always_comb begin
    if (held_valid) assume (s_axis_trig_tvalid && s_axis_trig_tdata == held_data &&
                            s_axis_trig_tlast == held_last);
  end

  // The reader never holds ready low for more than two clocks
  logic [1:0] ready_low;
  always_ff @(posedge clk) ready_low <= rd_win_ready ? 2'd0 : ready_low + 2'd1;
  always_comb assume (init || ready_low < 2'd2 || rd_win_ready);

  // Two marked triggers, A (low bits 01 of word 0) queued before B (10), all others unmarked
  wire queue_push = dut.queue_push;
  wire [1:0] push_mark = dut.trig_word0[1:0];
  wire win_take = trig_win_valid && rd_win_ready;
  wire start_take = win_take && trig_win_start;
  wire [1:0] start_mark = trig_win_words[1:0];

  logic pushed_a;
  logic pushed_b;
  logic started_a;
  logic started_b;
  logic [4:0] outstanding;
  logic in_dump;
  logic [VRB_CHANNEL_W-1:0] next_channel;
  logic [5:0] stall;

  always_comb begin
    if (queue_push && push_mark == 2'b01) assume (!pushed_a);
    if (queue_push && push_mark == 2'b10) assume (pushed_a && !pushed_b);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_a <= 1'b0;
      pushed_b <= 1'b0;
      started_a <= 1'b0;
      started_b <= 1'b0;
      outstanding <= '0;
      in_dump <= 1'b0;
      next_channel <= '0;
      stall <= '0;
    end else begin
      if (queue_push && push_mark == 2'b01) pushed_a <= 1'b1;
      if (queue_push && push_mark == 2'b10) pushed_b <= 1'b1;
      if (start_take && start_mark == 2'b01) started_a <= 1'b1;
      if (start_take && start_mark == 2'b10) started_b <= 1'b1;
      outstanding <= outstanding + 5'(queue_push) - 5'(start_take);
      if (win_take) begin
        in_dump <= trig_win_start || !trig_win_last;
        next_channel <= trig_win_start ? '0 : next_channel + 1'b1;
      end
      stall <= (trig_busy && !win_take) ? stall + 1'b1 : '0;
    end
  end

`ifdef VRB_TRIG_ORDER
  // Where each trigger that has no start item taken yet is held, oldest first: the output
  // buffer, the skid entry, pipeline stages 9 down to 1 (start items only), the reference-time
  // unit, and the live queue entries from the read pointer
  localparam int ITEM_TAG_LSB = 1 + VRB_COUNT_W + VRB_FRAME_W;
  localparam int PLACES = 2 + 9 + 1 + VRB_TRIG_DEPTH;
  localparam logic [2:0] REF_IDLE = 3'd0;
  localparam logic [2:0] REF_LOAD = 3'd1;
  localparam logic [2:0] REF_READY = 3'd6;

  logic [PLACES-1:0] place_live;
  logic [PLACES-1:0] place_bank;
  logic [1:0] place_mark[PLACES];
  logic [4:0] held;
  logic [3:0] live_a;
  logic [3:0] live_b;
  logic b_before_a;
  logic [VRB_TRIG_W-1:0] offset;
  logic [3:0] starts_in_bank[2];
  logic [1:0] bank_in_flight;
  logic [3:0] tags[11];
  logic [1:0] queue_slot;
  logic items_out_of_order;

  always_comb begin
    tags[0] = {dut.u_sweep.win_out_item[ITEM_TAG_LSB+1+:3], dut.u_sweep.win_out_valid};
    tags[1] = {dut.u_sweep.win_skid_item[ITEM_TAG_LSB+1+:3], dut.u_sweep.win_skid_valid};
    tags[2] = dut.u_sweep.tag_s9[3:0];
    tags[3] = dut.u_sweep.tag_s8[3:0];
    tags[4] = dut.u_sweep.tag_s7[3:0];
    tags[5] = dut.u_sweep.tag_s6[3:0];
    tags[6] = dut.u_sweep.tag_s5[3:0];
    tags[7] = dut.u_sweep.tag_s4[3:0];
    tags[8] = dut.u_sweep.tag_s3[3:0];
    tags[9] = dut.u_sweep.tag_s2[3:0];
    tags[10] = dut.u_sweep.tag_s1[3:0];
    for (int b = 0; b < 2; b++) starts_in_bank[b] = '0;
    bank_in_flight = 2'b00;
    for (int i = 0; i < 11; i++) begin
      place_live[i] = tags[i][0] && tags[i][1];
      place_bank[i] = tags[i][3];
      place_mark[i] = dut.u_sweep.bank_words[tags[i][3]][1:0];
      if (place_live[i]) starts_in_bank[tags[i][3]] = starts_in_bank[tags[i][3]] + 1'b1;
      if (tags[i][0]) bank_in_flight[tags[i][3]] = 1'b1;
    end
    place_live[11] = dut.u_ref.ref_state != REF_IDLE;
    place_bank[11] = 1'b0;
    place_mark[11] = (dut.u_ref.ref_state == REF_LOAD) ? dut.queue_rdata[1:0] : dut.u_ref.ref_words[1:0];
    for (int j = 0; j < VRB_TRIG_DEPTH; j++) begin
      offset = VRB_TRIG_W'(j);
      queue_slot = dut.queue_rd_ptr + 2'(j);
      place_live[12+j] = offset < dut.queue_count;
      place_bank[12+j] = 1'b0;
      place_mark[12+j] = dut.u_queue_ram.g_flops.mem[queue_slot][1:0];
    end
    // Within a bank the start item is the oldest item in flight and the last one the youngest,
    // and the sweep never issues into a bank whose last item is still in flight
    items_out_of_order = 1'b0;
    for (int i = 0; i < 11; i++) begin
      if (tags[i][0] && tags[i][1] && tags[i][2]) items_out_of_order = 1'b1;
      if (tags[i][0] && tags[i][2] && dut.u_sweep.sweep_issuing && tags[i][3] == dut.u_sweep.sweep_bank)
        items_out_of_order = 1'b1;
      for (int j = i + 1; j < 11; j++) begin
        if (tags[i][0] && tags[j][0] && tags[i][3] == tags[j][3] && (tags[i][2] || tags[j][1]))
          items_out_of_order = 1'b1;
      end
    end
    held = '0;
    live_a = '0;
    live_b = '0;
    b_before_a = 1'b0;
    for (int i = 0; i < PLACES; i++) begin
      if (place_live[i]) begin
        held = held + 1'b1;
        if (place_mark[i] == 2'b10 && live_a == 0) b_before_a = 1'b1;
        if (place_mark[i] == 2'b01) live_a = live_a + 1'b1;
        if (place_mark[i] == 2'b10) live_b = live_b + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      // A start item for every queued trigger, none for a dropped one, in queue order
      assert (outstanding <= OUTSTANDING);
      if (start_take) assert (outstanding != 0);
      if (start_take && start_mark == 2'b01) assert (pushed_a && !started_a);
      if (start_take && start_mark == 2'b10) assert (pushed_b && started_a && !started_b);

      // Idle only when every queued trigger has had its start item and the last item is taken
      if (!trig_busy) assert (outstanding == 0 && !trig_win_valid);

      // Lemmas: every trigger without a start item is held once, in order, by a live place
      assert (held == outstanding);
      assert (live_a == 4'(pushed_a && !started_a));
      assert (live_b == 4'(pushed_b && !started_b));
      assert (!b_before_a || live_a == 0);
      assert (!started_b || started_a);
      assert (!started_a || pushed_a);
      assert (!started_b || pushed_b);
      assert (!pushed_b || pushed_a);

      // Lemmas: queue pointers and tready, the reference unit's states, the banks in flight
      assert (dut.queue_count <= VRB_TRIG_DEPTH);
      assert (dut.queue_wr_ptr == dut.queue_rd_ptr + 2'(dut.queue_count));
      assert (!dut.trig_tready || dut.queue_count != VRB_TRIG_W'(VRB_TRIG_DEPTH));
      assert (dut.u_ref.ref_state <= REF_READY);
      assert (!dut.u_sweep.win_skid_valid || dut.u_sweep.win_out_valid);
      assert (!items_out_of_order);
      for (int b = 0; b < 2; b++) begin
        assert (starts_in_bank[b] <= 4'd1);
        assert (!bank_in_flight[b] || dut.u_sweep.sweep_pending[b]);
      end
    end
  end
`else
  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      // A dump is a start item, then channels 0 up with only the last one marked
      if (trig_win_valid && trig_win_start) assert (!in_dump && !trig_win_last);
      if (trig_win_valid && !trig_win_start) begin
        assert (in_dump);
        assert (trig_win_channel == next_channel);
        assert (trig_win_last == (trig_win_channel == VRB_CHANNEL_W'(VRB_CHANNELS - 1)));
      end

      // Idle only between dumps
      if (!trig_busy) assert (!in_dump);

      // Progress within a bound
      assert (stall < STALL_BOUND);
    end
  end

  // The proof is not vacuous: two marked triggers both reach their start items
  always_ff @(posedge clk) begin
    if (rst_n && !init) cover (start_take && start_mark == 2'b10);
  end
`endif

endmodule

// Window sweep: one start item and then one channel window a clock for every trigger
//
// A trigger's reference time and spans are copied into one of two banks, so the next trigger
// can start as soon as the last channel of the current one has been issued. Each channel reads
// its delay word and runs down a nine-stage pipeline that forms the product, the centre, both
// clamped ends and the frame range. The whole pipeline moves together, and a two-entry output
// buffer with a registered ready takes up the reader's backpressure.
module mfb_vrb_trig_sweep (
    clk,
    rst_n,
    ref_valid,
    sweep_take,
    ref_words,
    ref_t,
    ref_low,
    ref_high,
    ref_trial,
    ref_beam,
    regs_delay_we,
    regs_delay_re,
    regs_delay_addr,
    regs_delay_wdata,
    trig_delay_rdata,
    trig_win_valid,
    rd_win_ready,
    trig_win_start,
    trig_win_words,
    trig_win_ref,
    trig_win_beam,
    trig_win_channel,
    trig_win_frame,
    trig_win_frames,
    trig_win_cut,
    trig_win_last,
    sweep_busy
);

  `include "mfb_vrb_defs.vh"

  localparam SPAN_W = VRB_PRE_W + 1;
  localparam PRODUCT_W = VRB_TRIAL_W + VRB_DELAY_W + 1;
  localparam OFFSET_W = PRODUCT_W - VRB_DELAY_FRAC;
  localparam DELAY_PIECE = 12;
  localparam FRAME_HIGH_W = VRB_FRAME_W - 32;
  localparam [VRB_CHANNEL_W-1:0] LAST_CHANNEL = {VRB_CHANNEL_W{1'b1}};
  localparam [31:0] MAXP_WIDE = VRB_MAX_PACKETS;
  localparam [VRB_COUNT_W-1:0] MAXP = VRB_MAX_PACKETS;

  // Item tag carried down the pipeline
  localparam TAG_VALID = 0;
  localparam TAG_START = 1;
  localparam TAG_LAST = 2;
  localparam TAG_BANK = 3;
  localparam TAG_CHANNEL_LSB = 4;
  localparam TAG_W = TAG_CHANNEL_LSB + VRB_CHANNEL_W;

  // Output item
  localparam ITEM_CUT = 0;
  localparam ITEM_FRAMES_LSB = 1;
  localparam ITEM_FRAME_LSB = ITEM_FRAMES_LSB + VRB_COUNT_W;
  localparam ITEM_TAG_LSB = ITEM_FRAME_LSB + VRB_FRAME_W;
  localparam ITEM_W = ITEM_TAG_LSB + TAG_W;

  input wire clk;
  input wire rst_n;

  input wire ref_valid;
  output wire sweep_take;
  input wire [127:0] ref_words;
  input wire [63:0] ref_t;
  input wire [SPAN_W-1:0] ref_low;
  input wire [SPAN_W-1:0] ref_high;
  input wire [VRB_TRIAL_W-1:0] ref_trial;
  input wire [VRB_BEAM_W-1:0] ref_beam;

  input wire regs_delay_we;
  input wire regs_delay_re;
  input wire [VRB_CHANNEL_W-1:0] regs_delay_addr;
  input wire [VRB_DELAY_W-1:0] regs_delay_wdata;
  output wire [VRB_DELAY_W-1:0] trig_delay_rdata;

  output wire trig_win_valid;
  input wire rd_win_ready;
  output wire trig_win_start;
  output wire [127:0] trig_win_words;
  output wire [63:0] trig_win_ref;
  output wire [VRB_BEAM_W-1:0] trig_win_beam;
  output wire [VRB_CHANNEL_W-1:0] trig_win_channel;
  output wire [VRB_FRAME_W-1:0] trig_win_frame;
  output wire [VRB_COUNT_W-1:0] trig_win_frames;
  output wire trig_win_cut;
  output wire trig_win_last;

  output wire sweep_busy;

  // Sweep
  reg sweep_issuing;
  reg sweep_bank;
  reg sweep_next_bank;
  reg [VRB_CHANNEL_W-1:0] sweep_channel;
  reg [1:0] sweep_pending;

  // Banks of the two newest triggers
  reg [127:0] bank_words[0:1];
  reg [63:0] bank_t[0:1];
  reg [SPAN_W-1:0] bank_low[0:1];
  reg [SPAN_W-1:0] bank_high[0:1];
  reg [VRB_TRIAL_W-1:0] bank_trial[0:1];
  reg [VRB_BEAM_W-1:0] bank_beam[0:1];

  // Pipeline
  reg [TAG_W-1:0] tag_s1;
  reg [TAG_W-1:0] tag_s2;
  reg [TAG_W-1:0] tag_s3;
  reg [TAG_W-1:0] tag_s4;
  reg [TAG_W-1:0] tag_s5;
  reg [TAG_W-1:0] tag_s6;
  reg [TAG_W-1:0] tag_s7;
  reg [TAG_W-1:0] tag_s8;
  reg [TAG_W-1:0] tag_s9;
  wire [VRB_DELAY_W-1:0] delay_s1;
  reg [VRB_DELAY_W-1:0] delay_s2;
  // Values of an item's bank are taken into a stage register a clock before they are used,
  // which is safe because a bank is written only while none of its items is in the pipeline
  reg [VRB_TRIAL_W-1:0] trial_for_low_s2;
  reg [VRB_TRIAL_W-1:0] trial_for_high_s2;
  reg [VRB_TRIAL_W+DELAY_PIECE-1:0] partial_low_s3;
  reg [VRB_TRIAL_W+DELAY_PIECE:0] partial_high_s3;
  reg [OFFSET_W-1:0] offset_s4;
  reg [31:0] t_low_s4;
  reg [31:0] centre_low_s5;
  reg centre_carry_s5;
  // The high half of t and its neighbours, so that stage 6 only picks one by the low carry and
  // the offset's sign
  reg [31:0] t_high_s5;
  reg [31:0] t_high_inc_s5;
  reg [31:0] t_high_dec_s5;
  reg offset_sign_s5;
  reg [SPAN_W-1:0] low_s5;
  reg [SPAN_W-1:0] high_s5;
  reg low_top_s6;
  reg high_top_s6;
  reg [31:0] centre_high_s6;
  reg [31:VRB_SAMPLE_SHIFT] first_low_s6;
  reg first_borrow_s6;
  reg [31:VRB_SAMPLE_SHIFT] last_low_s6;
  reg last_carry_s6;
  reg [VRB_FRAME_W-1:0] frame_first_s7;
  reg [VRB_FRAME_W-1:0] frame_last_s7;
  reg [VRB_FRAME_W-1:0] frame_first_s8;
  reg [FRAME_HIGH_W-1:0] frame_last_high_s8;
  reg [32:0] span_low_s8;
  reg [VRB_FRAME_W-1:0] frame_first_s9;
  reg span_high_zero_s9;
  reg span_low_short_s9;
  reg [VRB_COUNT_W-1:0] frames_short_s9;

  // Output buffer
  reg win_out_valid;
  reg [ITEM_W-1:0] win_out_item;
  reg win_skid_valid;
  reg [ITEM_W-1:0] win_skid_item;

  // The pipeline moves whenever the skid entry is free, so the reader's ready reaches only
  // the output buffer
  wire advance = !win_skid_valid;
  wire win_take = win_out_valid && rd_win_ready;
  wire win_out_last = win_out_item[ITEM_TAG_LSB+TAG_LAST];
  wire win_out_bank = win_out_item[ITEM_TAG_LSB+TAG_BANK];

  // Issue
  assign sweep_take = advance && !sweep_issuing && ref_valid && !sweep_pending[sweep_next_bank];
  wire sweep_read = advance && sweep_issuing;
  wire sweep_read_last = sweep_read && (sweep_channel == LAST_CHANNEL);

  wire [TAG_W-1:0] issue_tag;
  assign issue_tag[TAG_VALID] = sweep_take || sweep_read;
  assign issue_tag[TAG_START] = sweep_take;
  assign issue_tag[TAG_LAST] = sweep_read_last;
  assign issue_tag[TAG_BANK] = sweep_take ? sweep_next_bank : sweep_bank;
  assign issue_tag[TAG_CHANNEL_LSB+:VRB_CHANNEL_W] = sweep_channel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_issuing   <= 1'b0;
      sweep_bank      <= 1'b0;
      sweep_next_bank <= 1'b0;
      sweep_channel   <= {VRB_CHANNEL_W{1'b0}};
      sweep_pending   <= 2'b00;
    end else begin
      if (sweep_take) begin
        sweep_issuing   <= 1'b1;
        sweep_bank      <= sweep_next_bank;
        sweep_next_bank <= !sweep_next_bank;
        sweep_channel   <= {VRB_CHANNEL_W{1'b0}};
      end else if (sweep_read) begin
        sweep_channel <= sweep_channel + 1'b1;
        if (sweep_read_last) begin
          sweep_issuing <= 1'b0;
        end
      end
      if (sweep_take) begin
        sweep_pending[sweep_next_bank] <= 1'b1;
      end
      if (win_take && win_out_last) begin
        sweep_pending[win_out_bank] <= 1'b0;
      end
    end
  end

  assign sweep_busy = (sweep_pending != 2'b00);

  always @(posedge clk) begin
    if (sweep_take) begin
      bank_words[sweep_next_bank] <= ref_words;
      bank_t[sweep_next_bank]     <= ref_t;
      bank_low[sweep_next_bank]   <= ref_low;
      bank_high[sweep_next_bank]  <= ref_high;
      bank_trial[sweep_next_bank] <= ref_trial;
      bank_beam[sweep_next_bank]  <= ref_beam;
    end
  end

  // Delay table
  // The registers reach the table only while the block is idle, so they never meet a sweep
  // read. While the pipeline is held, the table's read data stands in for the first stage's
  // register, which is safe because nothing else reads or writes the table then.
  wire delay_en = sweep_read || regs_delay_we || regs_delay_re;
  wire [VRB_CHANNEL_W-1:0] delay_addr = sweep_read ? sweep_channel : regs_delay_addr;

  mfb_ram_sp #(
      .WIDTH (VRB_DELAY_W),
      .DEPTH (VRB_CHANNELS),
      .ADDR_W(VRB_CHANNEL_W)
  ) u_delay_ram (
      .clk      (clk),
      .ram_en   (delay_en),
      .ram_we   (regs_delay_we),
      .ram_addr (delay_addr),
      .ram_wdata(regs_delay_wdata),
      .ram_rdata(delay_s1)
  );

  assign trig_delay_rdata = delay_s1;

  // Tags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s1 <= {TAG_W{1'b0}};
      tag_s2 <= {TAG_W{1'b0}};
      tag_s3 <= {TAG_W{1'b0}};
      tag_s4 <= {TAG_W{1'b0}};
      tag_s5 <= {TAG_W{1'b0}};
      tag_s6 <= {TAG_W{1'b0}};
      tag_s7 <= {TAG_W{1'b0}};
      tag_s8 <= {TAG_W{1'b0}};
      tag_s9 <= {TAG_W{1'b0}};
    end else if (advance) begin
      tag_s1 <= issue_tag;
      tag_s2 <= tag_s1;
      tag_s3 <= tag_s2;
      tag_s4 <= tag_s3;
      tag_s5 <= tag_s4;
      tag_s6 <= tag_s5;
      tag_s7 <= tag_s6;
      tag_s8 <= tag_s7;
      tag_s9 <= tag_s8;
    end
  end

  wire bank_s1 = tag_s1[TAG_BANK];
  wire bank_s3 = tag_s3[TAG_BANK];
  wire bank_s4 = tag_s4[TAG_BANK];

  // One copy of the trial for each partial product, kept by attribute, because the timer found
  // the shared register's fan-out on the signed product's path
  (* keep *)
  always @(posedge clk) begin
    if (advance) begin
      trial_for_low_s2  <= bank_trial[bank_s1];
      trial_for_high_s2 <= bank_trial[bank_s1];
    end
  end

  // Stages 2 to 4: trial * DELAY from two registered partial products, then / 2^8 rounded
  // toward minus infinity, which is the product's upper bits
  wire signed [VRB_TRIAL_W:0] trial_signed_s2 = {1'b0, trial_for_high_s2};
  wire signed [VRB_DELAY_W-DELAY_PIECE-1:0] delay_high_s2 = delay_s2[VRB_DELAY_W-1:DELAY_PIECE];
  wire [VRB_TRIAL_W+DELAY_PIECE-1:0] partial_low = trial_for_low_s2 * delay_s2[DELAY_PIECE-1:0];
  wire signed [VRB_TRIAL_W+DELAY_PIECE:0] partial_high = trial_signed_s2 * delay_high_s2;
  // The floor drops the product's fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] product_s3 = {partial_high_s3, {DELAY_PIECE{1'b0}}} +
      {{(PRODUCT_W - VRB_TRIAL_W - DELAY_PIECE) {1'b0}}, partial_low_s3};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (advance) begin
      delay_s2 <= delay_s1;
      partial_low_s3 <= partial_low;
      partial_high_s3 <= partial_high;
      offset_s4 <= product_s3[PRODUCT_W-1:VRB_DELAY_FRAC];
      t_low_s4 <= bank_t[bank_s3][31:0];
    end
  end

  // Stages 5 and 6: centre tc = t + offset, and both window ends, low halves first
  wire [31:0] offset_low_s4 = {{(32 - OFFSET_W) {offset_s4[OFFSET_W-1]}}, offset_s4};
  wire [32:0] centre_low_sum = {1'b0, t_low_s4} + {1'b0, offset_low_s4};
  wire [31:0] centre_high_sum = (centre_carry_s5 == offset_sign_s5) ? t_high_s5 :
      centre_carry_s5 ? t_high_inc_s5 : t_high_dec_s5;
  // Only the frame bits of the window ends are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] first_low_sum = {1'b0, centre_low_s5} - {1'b0, low_s5[31:0]};
  wire [32:0] last_low_sum = {1'b0, centre_low_s5} + {1'b0, high_s5[31:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (advance) begin
      centre_low_s5   <= centre_low_sum[31:0];
      centre_carry_s5 <= centre_low_sum[32];
      offset_sign_s5  <= offset_s4[OFFSET_W-1];
      t_high_s5       <= bank_t[bank_s4][63:32];
      t_high_inc_s5   <= bank_t[bank_s4][63:32] + 1'b1;
      t_high_dec_s5   <= bank_t[bank_s4][63:32] - 1'b1;
      low_s5          <= bank_low[bank_s4];
      high_s5         <= bank_high[bank_s4];
      centre_high_s6  <= centre_high_sum;
      first_low_s6    <= first_low_sum[31:VRB_SAMPLE_SHIFT];
      first_borrow_s6 <= first_low_sum[32];
      last_low_s6     <= last_low_sum[31:VRB_SAMPLE_SHIFT];
      last_carry_s6   <= last_low_sum[32];
      low_top_s6      <= low_s5[32];
      high_top_s6     <= high_s5[32];
    end
  end

  // Stage 7: high halves, first clamped at zero and last at 2^64 - 1, kept as frames
  wire [32:0] first_high_sum = {1'b0, centre_high_s6} - {32'd0, low_top_s6} -
      {32'd0, first_borrow_s6};
  wire [32:0] last_high_sum = {1'b0, centre_high_s6} + {32'd0, high_top_s6} +
      {32'd0, last_carry_s6};

  always @(posedge clk) begin
    if (advance) begin
      frame_first_s7 <= first_high_sum[32] ? {VRB_FRAME_W{1'b0}} :
          {first_high_sum[31:0], first_low_s6};
      frame_last_s7 <= last_high_sum[32] ? {VRB_FRAME_W{1'b1}} : {last_high_sum[31:0], last_low_s6};
    end
  end

  // Stages 8 and 9: frame range, low half then high half, and the cut at MAXP
  wire [FRAME_HIGH_W:0] span_high_s8 = {1'b0, frame_last_high_s8} -
      {1'b0, frame_first_s8[VRB_FRAME_W-1:32]} - {{FRAME_HIGH_W{1'b0}}, span_low_s8[32]};

  always @(posedge clk) begin
    if (advance) begin
      frame_first_s8 <= frame_first_s7;
      frame_last_high_s8 <= frame_last_s7[VRB_FRAME_W-1:32];
      span_low_s8 <= {1'b0, frame_last_s7[31:0]} - {1'b0, frame_first_s7[31:0]};
      frame_first_s9 <= frame_first_s8;
      span_high_zero_s9 <= (span_high_s8 == {(FRAME_HIGH_W + 1) {1'b0}});
      span_low_short_s9 <= (span_low_s8[31:0] < MAXP_WIDE);
      frames_short_s9 <= span_low_s8[VRB_COUNT_W-1:0] + 1'b1;
    end
  end

  wire cut_s9 = !(span_high_zero_s9 && span_low_short_s9);
  wire [VRB_COUNT_W-1:0] frames_s9 = cut_s9 ? MAXP : frames_short_s9;
  wire [ITEM_W-1:0] item_s9 = {tag_s9, frame_first_s9, frames_s9, cut_s9};

  // Output buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_out_valid  <= 1'b0;
      win_skid_valid <= 1'b0;
    end else if (advance) begin
      if (!win_out_valid || win_take) begin
        win_out_valid <= tag_s9[TAG_VALID];
      end else if (tag_s9[TAG_VALID]) begin
        win_skid_valid <= 1'b1;
      end
    end else if (win_take) begin
      win_skid_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      if (!win_out_valid || win_take) begin
        win_out_item <= item_s9;
      end else begin
        win_skid_item <= item_s9;
      end
    end else if (win_take) begin
      win_out_item <= win_skid_item;
    end
  end

  assign trig_win_valid = win_out_valid;
  assign trig_win_start = win_out_item[ITEM_TAG_LSB+TAG_START];
  assign trig_win_last = win_out_last;
  assign trig_win_channel = win_out_item[ITEM_TAG_LSB+TAG_CHANNEL_LSB+:VRB_CHANNEL_W];
  assign trig_win_frame = win_out_item[ITEM_FRAME_LSB+:VRB_FRAME_W];
  assign trig_win_frames = win_out_item[ITEM_FRAMES_LSB+:VRB_COUNT_W];
  assign trig_win_cut = win_out_item[ITEM_CUT];
  assign trig_win_words = bank_words[win_out_bank];
  assign trig_win_ref = bank_t[win_out_bank];
  assign trig_win_beam = bank_beam[win_out_bank];

endmodule

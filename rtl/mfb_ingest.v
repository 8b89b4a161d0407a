// Input stream framing, block-set tracking and sample FIFO
//
// Header beats (tuser[0]) always end the current block, so a lost beat or TLAST never costs
// the next block. A block that ends early is padded with zero beats, and extra or stray data
// beats are dropped. A header that cuts a block short waits in a holding register while the
// block is padded, and is taken from there once the block is enabled. Accepted headers are checked against the open block set one clock after
// capture and go to the context manager through a short FIFO, ahead of their samples, which
// wait in a 64-beat FIFO in front of the decimator.
module mfb_ingest (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tvalid,
    s_axis_tlast,
    s_axis_tready,
    regs_enable,
    regs_active_beams,
    regs_active_trials,
    regs_bank_next,
    regs_flush,
    ingest_hdr_valid,
    ingest_hdr_ready,
    ingest_hdr_desc,
    ingest_hdr_first,
    ingest_smp_valid,
    ingest_smp_ready,
    ingest_smp_data,
    ingest_smp_pad,
    ingest_smp_last,
    ingest_smp_short,
    ingest_bset_start,
    ingest_bset_bank,
    ingest_bank_next,
    ingest_cnt_short,
    ingest_cnt_long,
    ingest_cnt_range,
    ingest_cnt_order,
    ingest_cnt_missing,
    ingest_idle
);

  `include "mfb_defs.vh"

  localparam BEATS = MFB_BLOCK / 4;
  localparam BEAT_W = $clog2(BEATS);
  localparam [BEAT_W-1:0] LAST_BEAT = {BEAT_W{1'b1}};

  localparam SMP_DEPTH = 64;
  localparam SMP_ADDR_W = 6;
  localparam SMP_W = 64 + 3;
  localparam HDR_DEPTH = 4;
  localparam HDR_ADDR_W = 2;
  localparam HDR_W = MFB_DESC_W + 1;

  localparam [1:0] ST_NONE = 2'd0;
  localparam [1:0] ST_ACCEPT = 2'd1;
  localparam [1:0] ST_PAD = 2'd2;
  localparam [1:0] ST_DROP = 2'd3;

  input wire clk;
  input wire rst_n;

  input wire [63:0] s_axis_tdata;
  // tuser[15] is reserved and ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MFB_TUSER_W-1:0] s_axis_tuser;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axis_tvalid;
  input wire s_axis_tlast;
  output wire s_axis_tready;

  input wire regs_enable;
  input wire [3:0] regs_active_beams;
  input wire [10:0] regs_active_trials;
  input wire regs_bank_next;
  input wire regs_flush;

  output wire ingest_hdr_valid;
  input wire ingest_hdr_ready;
  output wire [MFB_DESC_W-1:0] ingest_hdr_desc;
  output wire ingest_hdr_first;

  output wire ingest_smp_valid;
  input wire ingest_smp_ready;
  output wire [63:0] ingest_smp_data;
  output wire ingest_smp_pad;
  output wire ingest_smp_last;
  output wire ingest_smp_short;

  output reg ingest_bset_start;
  output reg ingest_bset_bank;
  output reg ingest_bank_next;
  output reg ingest_cnt_short;
  output reg ingest_cnt_long;
  output reg ingest_cnt_range;
  output reg ingest_cnt_order;
  output reg [10:0] ingest_cnt_missing;
  output wire ingest_idle;

  // Framing state
  reg [1:0] ingest_state;
  reg [BEAT_W-1:0] ingest_beat;
  reg ingest_tready;

  // Header that cut a block short, held while the block is padded
  reg hold_valid;
  reg [63:0] hold_data;
  reg [MFB_TUSER_W-1:0] hold_user;

  // Captured header
  reg hdr_valid_s1;
  reg [MFB_BEAM_W-1:0] hdr_beam_s1;
  reg [MFB_TRIAL_W-1:0] hdr_trial_s1;
  reg [MFB_INDEX_W-1:0] hdr_index_s1;
  reg hdr_first_s1;

  // Open block set
  reg bset_open;
  reg [MFB_BEAM_W-1:0] bset_beam;
  reg [MFB_TRIAL_W-1:0] bset_last;
  reg [MFB_INDEX_W-1:0] bset_index;
  reg bset_break;
  reg bset_bank;

  // Header FIFO
  reg [HDR_W-1:0] hdr_mem[0:HDR_DEPTH-1];
  reg [HDR_ADDR_W-1:0] hdr_wr_ptr;
  reg [HDR_ADDR_W-1:0] hdr_rd_ptr;
  reg [HDR_ADDR_W:0] hdr_count;

  // Sample FIFO: RAM plus a two-entry output buffer
  reg [SMP_ADDR_W-1:0] smp_wr_ptr;
  reg [SMP_ADDR_W-1:0] smp_rd_ptr;
  reg [SMP_ADDR_W:0] smp_count;
  reg smp_rd_pending;
  reg [1:0] smp_out_count;
  reg [SMP_W-1:0] smp_out0;
  reg [SMP_W-1:0] smp_out1;
  wire [SMP_W-1:0] smp_ram_rdata;

  // Stream handshake
  // tready comes straight from a flop, so it never depends on the beat on offer. A header
  // that arrives in mid-block is therefore taken at once, into the holding register.
  assign s_axis_tready = ingest_tready;

  wire take = s_axis_tvalid && ingest_tready;
  wire take_header = take && s_axis_tuser[0];
  wire take_data = take && !s_axis_tuser[0];
  wire between_blocks = (ingest_state == ST_NONE) || (ingest_state == ST_DROP);

  wire hdr_room = ({1'b0, hdr_count} + hdr_valid_s1) < HDR_DEPTH;
  wire hold_take = (ingest_state == ST_ACCEPT) && take_header;
  wire hold_release = hold_valid && between_blocks && regs_enable && hdr_room;

  // Header in effect, from the holding register or the stream
  wire [63:0] hdr_data = hold_valid ? hold_data : s_axis_tdata;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MFB_TUSER_W-1:0] hdr_user = hold_valid ? hold_user : s_axis_tuser;
  /* verilator lint_on UNUSEDSIGNAL */
  wire hdr_take = hold_release || (between_blocks && take_header);
  wire [MFB_BEAM_W-1:0] beat_beam = hdr_user[3:1];
  wire [MFB_TRIAL_W-1:0] beat_trial = hdr_user[13:4];
  wire beat_in_range = ({1'b0, beat_beam} < regs_active_beams) &&
      ({1'b0, beat_trial} < regs_active_trials);

  wire cut_by_tlast = (ingest_state == ST_ACCEPT) && take_data && s_axis_tlast &&
      (ingest_beat != LAST_BEAT);

  // Sample FIFO write
  wire smp_room = (smp_count < SMP_DEPTH);
  wire pad_push = (ingest_state == ST_PAD) && smp_room;
  wire data_push = (ingest_state == ST_ACCEPT) && take_data;
  wire smp_push = pad_push || data_push;
  wire push_last = (ingest_beat == LAST_BEAT);
  wire [SMP_W-1:0] smp_push_word = {
    pad_push && push_last, push_last, pad_push, pad_push ? 64'd0 : s_axis_tdata
  };

  // Framing
  reg [1:0] state_next;
  reg [BEAT_W-1:0] beat_next;

  always @(*) begin
    state_next = ingest_state;
    beat_next  = ingest_beat;
    case (ingest_state)
      ST_ACCEPT: begin
        if (hold_take) begin
          state_next = ST_PAD;
        end else if (data_push) begin
          beat_next = ingest_beat + 1'b1;
          if (push_last) begin
            state_next = ST_NONE;
          end else if (s_axis_tlast) begin
            state_next = ST_PAD;
          end
        end
      end

      ST_PAD: begin
        if (pad_push) begin
          beat_next = ingest_beat + 1'b1;
          if (push_last) begin
            state_next = ST_NONE;
          end
        end
      end

      default: begin
        if (hdr_take) begin
          beat_next  = {BEAT_W{1'b0}};
          state_next = beat_in_range ? ST_ACCEPT : ST_DROP;
        end else if (take_data) begin
          state_next = ST_DROP;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_state     <= ST_NONE;
      ingest_beat      <= {BEAT_W{1'b0}};
      ingest_cnt_short <= 1'b0;
      ingest_cnt_long  <= 1'b0;
      ingest_cnt_range <= 1'b0;
    end else begin
      ingest_state     <= state_next;
      ingest_beat      <= beat_next;
      ingest_cnt_short <= hold_take || cut_by_tlast;
      ingest_cnt_long  <= (ingest_state == ST_NONE) && take_data;
      ingest_cnt_range <= hdr_take && !beat_in_range;
    end
  end

  // Holding register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (hold_take) begin
      hold_valid <= 1'b1;
    end else if (hold_release) begin
      hold_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (hold_take) begin
      hold_data <= s_axis_tdata;
      hold_user <= s_axis_tuser;
    end
  end

  // Occupancy after this clock, for the next clock's tready
  wire hdr_pop = ingest_hdr_valid && ingest_hdr_ready;
  wire hdr_valid_next = hdr_take && beat_in_range;
  wire [HDR_ADDR_W:0] hdr_count_next = hdr_count + hdr_valid_s1 - hdr_pop;
  wire hdr_room_next = ({1'b0, hdr_count_next} + hdr_valid_next) < HDR_DEPTH;
  wire smp_pop = ingest_smp_valid && ingest_smp_ready;
  // A RAM read is only started while the output buffer has a free place for it, so the read
  // never waits on the decimator.
  wire smp_read = (smp_count != 0) && ({1'b0, smp_out_count} + smp_rd_pending < 3'd2);
  wire [SMP_ADDR_W:0] smp_count_next = smp_count + smp_push - smp_read;
  wire hold_next = hold_take || (hold_valid && !hold_release);

  // Data beats are taken in mid-block whatever the enable, headers only while enabled
  reg ready_next;
  always @(*) begin
    case (state_next)
      ST_ACCEPT: ready_next = (smp_count_next < SMP_DEPTH);
      ST_PAD: ready_next = 1'b0;
      default: ready_next = regs_enable && hdr_room_next;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_tready <= 1'b0;
    end else begin
      ingest_tready <= ready_next && !hold_next;
    end
  end

  // Header capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_s1 <= 1'b0;
    end else begin
      hdr_valid_s1 <= hdr_valid_next;
    end
  end

  always @(posedge clk) begin
    if (hdr_take) begin
      hdr_beam_s1  <= beat_beam;
      hdr_trial_s1 <= beat_trial;
      hdr_index_s1 <= hdr_data;
      hdr_first_s1 <= hdr_user[14];
    end
  end

  // Block-set check
  wire [10:0] trial_ext = {1'b0, hdr_trial_s1};
  wire [10:0] last_ext = {1'b0, bset_last};
  wire [10:0] final_trial = regs_active_trials - 1'b1;
  wire bset_continue = bset_open && (hdr_beam_s1 == bset_beam) && (hdr_trial_s1 > bset_last) &&
      (hdr_index_s1 == bset_index);
  wire [10:0] skipped = trial_ext - last_ext - 1'b1;
  wire [10:0] left_open = bset_open ? (final_trial - last_ext) : 11'd0;
  wire [10:0] missing = bset_continue ? skipped : (left_open + trial_ext);
  wire order_error = !bset_continue && (bset_open || (hdr_trial_s1 != 0));
  wire bset_end = (trial_ext == final_trial);
  wire desc_break = bset_continue ? bset_break : order_error;
  wire desc_bank = bset_continue ? bset_bank : ingest_bank_next;

  reg [MFB_DESC_W-1:0] hdr_desc_s1;
  always @(*) begin
    hdr_desc_s1 = {MFB_DESC_W{1'b0}};
    hdr_desc_s1[MFB_DESC_BEAM_LSB+:MFB_BEAM_W] = hdr_beam_s1;
    hdr_desc_s1[MFB_DESC_TRIAL_LSB+:MFB_TRIAL_W] = hdr_trial_s1;
    hdr_desc_s1[MFB_DESC_INDEX_LSB+:MFB_INDEX_W] = hdr_index_s1;
    hdr_desc_s1[MFB_DESC_VERDICT_LSB+:2] = MFB_VERDICT_CONT;
    hdr_desc_s1[MFB_DESC_CBANK_BIT] = desc_bank;
    hdr_desc_s1[MFB_DESC_BSET_START_BIT] = !bset_continue;
    hdr_desc_s1[MFB_DESC_BSET_END_BIT] = bset_end;
    hdr_desc_s1[MFB_DESC_BREAK_BIT] = desc_break;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bset_open          <= 1'b0;
      bset_beam          <= {MFB_BEAM_W{1'b0}};
      bset_last          <= {MFB_TRIAL_W{1'b0}};
      bset_index         <= {MFB_INDEX_W{1'b0}};
      bset_break         <= 1'b0;
      bset_bank          <= 1'b0;
      ingest_bset_start  <= 1'b0;
      ingest_bset_bank   <= 1'b0;
      ingest_bank_next   <= 1'b0;
      ingest_cnt_order   <= 1'b0;
      ingest_cnt_missing <= 11'd0;
    end else begin
      ingest_bset_start  <= hdr_valid_s1 && !bset_continue;
      ingest_bset_bank   <= desc_bank;
      ingest_bank_next   <= regs_bank_next;
      ingest_cnt_order   <= hdr_valid_s1 && order_error;
      ingest_cnt_missing <= hdr_valid_s1 ? missing : 11'd0;
      if (hdr_valid_s1) begin
        bset_open  <= !bset_end;
        bset_beam  <= hdr_beam_s1;
        bset_last  <= hdr_trial_s1;
        bset_index <= hdr_index_s1;
        bset_break <= desc_break;
        bset_bank  <= desc_bank;
      end else if (regs_flush) begin
        bset_open <= 1'b0;
      end
    end
  end

  // Header FIFO
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_wr_ptr <= {HDR_ADDR_W{1'b0}};
      hdr_rd_ptr <= {HDR_ADDR_W{1'b0}};
      hdr_count  <= {(HDR_ADDR_W + 1) {1'b0}};
    end else begin
      if (hdr_valid_s1) begin
        hdr_wr_ptr <= hdr_wr_ptr + 1'b1;
      end
      if (hdr_pop) begin
        hdr_rd_ptr <= hdr_rd_ptr + 1'b1;
      end
      hdr_count <= hdr_count_next;
    end
  end

  always @(posedge clk) begin
    if (hdr_valid_s1) begin
      hdr_mem[hdr_wr_ptr] <= {hdr_first_s1, hdr_desc_s1};
    end
  end

  wire [HDR_W-1:0] hdr_head = hdr_mem[hdr_rd_ptr];
  assign ingest_hdr_valid = (hdr_count != 0);
  assign ingest_hdr_desc  = hdr_head[MFB_DESC_W-1:0];
  assign ingest_hdr_first = hdr_head[MFB_DESC_W];

  // Sample FIFO
  mfb_ram_1r1w #(
      .WIDTH (SMP_W),
      .DEPTH (SMP_DEPTH),
      .ADDR_W(SMP_ADDR_W)
  ) u_smp_ram (
      .clk      (clk),
      .ram_we   (smp_push),
      .ram_waddr(smp_wr_ptr),
      .ram_wdata(smp_push_word),
      .ram_re   (smp_read),
      .ram_raddr(smp_rd_ptr),
      .ram_rdata(smp_ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_wr_ptr     <= {SMP_ADDR_W{1'b0}};
      smp_rd_ptr     <= {SMP_ADDR_W{1'b0}};
      smp_count      <= {(SMP_ADDR_W + 1) {1'b0}};
      smp_rd_pending <= 1'b0;
      smp_out_count  <= 2'd0;
    end else begin
      smp_rd_pending <= smp_read;
      if (smp_push) begin
        smp_wr_ptr <= smp_wr_ptr + 1'b1;
      end
      if (smp_read) begin
        smp_rd_ptr <= smp_rd_ptr + 1'b1;
      end
      smp_count <= smp_count_next;
      case ({
        smp_rd_pending, smp_pop
      })
        2'b10:   smp_out_count <= smp_out_count + 1'b1;
        2'b01:   smp_out_count <= smp_out_count - 1'b1;
        default: smp_out_count <= smp_out_count;
      endcase
    end
  end

  // Output buffer, head in smp_out0
  always @(posedge clk) begin
    if (smp_pop) begin
      smp_out0 <= smp_out1;
    end
    if (smp_rd_pending) begin
      if ((smp_out_count == 2'd0) || ((smp_out_count == 2'd1) && smp_pop)) begin
        smp_out0 <= smp_ram_rdata;
      end else begin
        smp_out1 <= smp_ram_rdata;
      end
    end
  end

  assign ingest_smp_valid = (smp_out_count != 0);
  assign ingest_smp_data = smp_out0[63:0];
  assign ingest_smp_pad = smp_out0[64];
  assign ingest_smp_last = smp_out0[65];
  assign ingest_smp_short = smp_out0[66];

  // A header held while disabled waits for the next enable and does not keep the block busy
  assign ingest_idle = between_blocks && !(hold_valid && regs_enable) && !hdr_valid_s1 &&
      (hdr_count == 0) && (smp_count == 0) && !smp_rd_pending && (smp_out_count == 0);

endmodule

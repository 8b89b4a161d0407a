// Input stream framing, block-set tracking and sample FIFO
//
// Header beats (tuser[0]) always end the current block, so a lost beat or TLAST never costs
// the next block. A block that ends early is padded with zero beats, and extra or stray data
// beats are dropped. Accepted headers are checked against the open block set one clock after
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
  output reg ingest_cnt_short;
  output reg ingest_cnt_long;
  output reg ingest_cnt_range;
  output reg ingest_cnt_order;
  output reg [10:0] ingest_cnt_missing;
  output wire ingest_idle;

  // Framing state
  reg [1:0] ingest_state;
  reg [BEAT_W-1:0] ingest_beat;
  reg ingest_live;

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

  // Beat classification
  wire beat_header = s_axis_tuser[0];
  wire [MFB_BEAM_W-1:0] beat_beam = s_axis_tuser[3:1];
  wire [MFB_TRIAL_W-1:0] beat_trial = s_axis_tuser[13:4];
  wire beat_in_range = ({1'b0, beat_beam} < regs_active_beams) &&
      ({1'b0, beat_trial} < regs_active_trials);

  wire smp_room = (smp_count < SMP_DEPTH);
  wire hdr_room = ({1'b0, hdr_count} + hdr_valid_s1) < HDR_DEPTH;
  wire between_blocks = (ingest_state == ST_NONE) || (ingest_state == ST_DROP);

  reg stream_ready;
  always @(*) begin
    case (ingest_state)
      ST_ACCEPT: stream_ready = !beat_header && smp_room;
      ST_PAD: stream_ready = 1'b0;
      default: stream_ready = ingest_live && regs_enable && (!beat_header || hdr_room);
    endcase
  end

  assign s_axis_tready = stream_ready;

  wire take = s_axis_tvalid && stream_ready;
  wire take_header = take && beat_header;
  wire take_data = take && !beat_header;
  wire cut_by_header = (ingest_state == ST_ACCEPT) && s_axis_tvalid && beat_header;
  wire cut_by_tlast = (ingest_state == ST_ACCEPT) && take_data && s_axis_tlast &&
      (ingest_beat != LAST_BEAT);

  // Sample FIFO write
  wire pad_push = (ingest_state == ST_PAD) && smp_room;
  wire data_push = (ingest_state == ST_ACCEPT) && take_data;
  wire smp_push = pad_push || data_push;
  wire push_last = (ingest_beat == LAST_BEAT);
  wire [SMP_W-1:0] smp_push_word = {
    pad_push && push_last, push_last, pad_push, pad_push ? 64'd0 : s_axis_tdata
  };

  // Hold tready low in reset whatever regs_enable shows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_live <= 1'b0;
    end else begin
      ingest_live <= 1'b1;
    end
  end

  // Framing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_state     <= ST_NONE;
      ingest_beat      <= {BEAT_W{1'b0}};
      ingest_cnt_short <= 1'b0;
      ingest_cnt_long  <= 1'b0;
      ingest_cnt_range <= 1'b0;
    end else begin
      ingest_cnt_short <= cut_by_header || cut_by_tlast;
      ingest_cnt_long  <= (ingest_state == ST_NONE) && take_data;
      ingest_cnt_range <= take_header && !beat_in_range;

      case (ingest_state)
        ST_ACCEPT: begin
          if (cut_by_header) begin
            ingest_state <= ST_PAD;
          end else if (data_push) begin
            ingest_beat <= ingest_beat + 1'b1;
            if (push_last) begin
              ingest_state <= ST_NONE;
            end else if (s_axis_tlast) begin
              ingest_state <= ST_PAD;
            end
          end
        end

        ST_PAD: begin
          if (pad_push) begin
            ingest_beat <= ingest_beat + 1'b1;
            if (push_last) begin
              ingest_state <= ST_NONE;
            end
          end
        end

        default: begin
          if (take_header) begin
            ingest_beat  <= {BEAT_W{1'b0}};
            ingest_state <= beat_in_range ? ST_ACCEPT : ST_DROP;
          end else if (take_data) begin
            ingest_state <= ST_DROP;
          end
        end
      endcase
    end
  end

  // Header capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_s1 <= 1'b0;
    end else begin
      hdr_valid_s1 <= take_header && beat_in_range;
    end
  end

  always @(posedge clk) begin
    if (take_header) begin
      hdr_beam_s1  <= beat_beam;
      hdr_trial_s1 <= beat_trial;
      hdr_index_s1 <= s_axis_tdata;
      hdr_first_s1 <= s_axis_tuser[14];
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
  wire desc_bank = bset_continue ? bset_bank : regs_bank_next;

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
      ingest_cnt_order   <= 1'b0;
      ingest_cnt_missing <= 11'd0;
    end else begin
      ingest_bset_start  <= hdr_valid_s1 && !bset_continue;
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
  wire hdr_pop = ingest_hdr_valid && ingest_hdr_ready;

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
      case ({
        hdr_valid_s1, hdr_pop
      })
        2'b10:   hdr_count <= hdr_count + 1'b1;
        2'b01:   hdr_count <= hdr_count - 1'b1;
        default: hdr_count <= hdr_count;
      endcase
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
  // A RAM read is only started while the output buffer has a free place for it, so the read
  // never waits on the decimator.
  wire smp_pop = ingest_smp_valid && ingest_smp_ready;
  wire smp_read = (smp_count != 0) && ({1'b0, smp_out_count} + smp_rd_pending < 3'd2);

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
      case ({
        smp_push, smp_read
      })
        2'b10:   smp_count <= smp_count + 1'b1;
        2'b01:   smp_count <= smp_count - 1'b1;
        default: smp_count <= smp_count;
      endcase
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

  assign ingest_idle = between_blocks && !hdr_valid_s1 && (hdr_count == 0) && (smp_count == 0) &&
      !smp_rd_pending && (smp_out_count == 0);

endmodule

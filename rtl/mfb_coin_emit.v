// List emitter of the coincidence stage. The oldest judged list is read from the record store one
// record a clock, with each record's judged mask and flag, and leaves through a two-entry queue.
// The header gets the judged counts, and in the drop mode flagged records are left out. With the
// mode off the same queue carries the arriving beats straight through.
module mfb_coin_emit (
    clk,
    rst_n,
    emit_drop,
    emit_ready,
    emit_base,
    emit_count,
    emit_flagged,
    emit_partial,
    emit_done,
    emit_rd_en,
    emit_rd_addr,
    emit_rd_rec,
    emit_rd_mask,
    emit_bypass_valid,
    emit_bypass_ready,
    emit_bypass_beat,
    coin_lst_valid,
    coin_lst_ready,
    coin_lst_rec,
    coin_lst_first,
    coin_lst_last,
    emit_idle
);

  `include "mfb_defs.vh"
  `include "mfb_coin_key.vh"

  localparam FLAG_W = MFB_COIN_MASK_W + 1;
  localparam ENTRY_W = MFB_REC_W + 2;
  localparam [MFB_REC_PTR_W-1:0] LAST_SLOT = MFB_COIN_RECS - 1;

  input wire clk;
  input wire rst_n;
  input wire emit_drop;

  // Oldest stored list, valid while emit_ready
  input wire emit_ready;
  input wire [MFB_REC_PTR_W-1:0] emit_base;
  input wire [MFB_COIN_N_W-1:0] emit_count;
  input wire [MFB_COIN_N_W-1:0] emit_flagged;
  input wire emit_partial;
  output wire emit_done;

  // Record store and mask reads, data one clock later
  output wire emit_rd_en;
  output reg [MFB_REC_PTR_W-1:0] emit_rd_addr;
  input wire [MFB_REC_W-1:0] emit_rd_rec;
  input wire [FLAG_W-1:0] emit_rd_mask;

  // Beats passed through unchanged with the mode off, first and last above the record
  input wire emit_bypass_valid;
  output wire emit_bypass_ready;
  input wire [ENTRY_W-1:0] emit_bypass_beat;

  output wire coin_lst_valid;
  input wire coin_lst_ready;
  output wire [MFB_REC_W-1:0] coin_lst_rec;
  output wire coin_lst_first;
  output wire coin_lst_last;
  output wire emit_idle;

  // Read sequencer
  reg reading;
  reg [MFB_COIN_N_W-1:0] read_left;
  reg [MFB_COIN_N_W-1:0] list_kept;
  reg [MFB_COIN_N_W-1:0] list_flagged;
  reg list_partial;
  reg list_drop;

  // Output queue
  reg [ENTRY_W-1:0] queue_entry[0:1];
  reg queue_wr;
  reg queue_rd;
  reg [1:0] queue_count;

  reg header_next;
  reg fetch_valid;
  reg fetch_header;
  reg [MFB_COIN_N_W-1:0] sent_count;

  wire queue_pop = coin_lst_valid && coin_lst_ready;
  wire room = ({1'b0, queue_count} + {2'b00, fetch_valid}) < 3'd2;
  wire start = !reading && emit_ready;

  assign emit_rd_en = reading && room;
  assign emit_done  = emit_rd_en && (read_left == {MFB_COIN_N_W{1'b0}});

  wire [MFB_REC_PTR_W-1:0] next_addr = (emit_rd_addr == LAST_SLOT) ? {MFB_REC_PTR_W{1'b0}} :
      emit_rd_addr + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading <= 1'b0;
      read_left <= {MFB_COIN_N_W{1'b0}};
      list_kept <= {MFB_COIN_N_W{1'b0}};
      list_flagged <= {MFB_COIN_N_W{1'b0}};
      list_partial <= 1'b0;
      list_drop <= 1'b0;
      emit_rd_addr <= {MFB_REC_PTR_W{1'b0}};
      header_next <= 1'b0;
      fetch_valid <= 1'b0;
      fetch_header <= 1'b0;
    end else begin
      if (start) begin
        reading <= 1'b1;
        read_left <= emit_count;
        list_kept <= emit_drop ? emit_count - emit_flagged : emit_count;
        list_flagged <= emit_flagged;
        list_partial <= emit_partial;
        list_drop <= emit_drop;
        emit_rd_addr <= emit_base;
        header_next <= 1'b1;
      end else if (emit_rd_en) begin
        emit_rd_addr <= next_addr;
        header_next <= 1'b0;
        read_left <= read_left - 1'b1;
        if (emit_done) begin
          reading <= 1'b0;
        end
      end
      fetch_valid  <= emit_rd_en;
      fetch_header <= emit_rd_en && header_next;
    end
  end

  // Record with its judged fields, dropped here when flagged in the drop mode
  wire fetch_flag = emit_rd_mask[MFB_COIN_MASK_W];
  wire [MFB_COIN_COUNT_W-1:0] header_kept = {{(MFB_COIN_COUNT_W - MFB_COIN_N_W) {1'b0}}, list_kept};
  wire [MFB_COIN_COUNT_W-1:0] header_flagged = {
    {(MFB_COIN_COUNT_W - MFB_COIN_N_W) {1'b0}}, list_flagged
  };
  wire fetch_keep = fetch_header || !(list_drop && fetch_flag);
  wire fetch_last = fetch_header ? (list_kept == {MFB_COIN_N_W{1'b0}}) :
      (sent_count + 1'b1 == list_kept);

  reg [MFB_REC_W-1:0] fetch_rec;

  always @(*) begin
    fetch_rec = emit_rd_rec;
    if (fetch_header) begin
      fetch_rec[MFB_LH_COUNT_LSB+:MFB_COIN_COUNT_W] = header_kept;
      fetch_rec[MFB_LH_PARTIAL_BIT] = list_partial;
      fetch_rec[MFB_LH_FLAGGED_LSB+:MFB_COIN_COUNT_W] = header_flagged;
      fetch_rec[MFB_LH_REMOVED_LSB+:MFB_COIN_COUNT_W] = list_drop ? header_flagged :
          {MFB_COIN_COUNT_W{1'b0}};
    end else begin
      fetch_rec[MFB_CR_COIN_MASK_LSB+:MFB_COIN_MASK_W] = emit_rd_mask[MFB_COIN_MASK_W-1:0];
      fetch_rec[MFB_CR_COIN_FLAG_BIT] = fetch_flag;
    end
  end

  assign emit_bypass_ready = (queue_count != 2'd2);
  wire bypass_push = emit_bypass_valid && emit_bypass_ready;
  wire queue_push = (fetch_valid && fetch_keep) || bypass_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr <= 1'b0;
      queue_rd <= 1'b0;
      queue_count <= 2'd0;
      sent_count <= {MFB_COIN_N_W{1'b0}};
    end else begin
      if (queue_push) begin
        queue_wr   <= !queue_wr;
        sent_count <= fetch_header ? {MFB_COIN_N_W{1'b0}} : sent_count + 1'b1;
      end
      if (queue_pop) begin
        queue_rd <= !queue_rd;
      end
      queue_count <= queue_count + {1'b0, queue_push} - {1'b0, queue_pop};
    end
  end

  always @(posedge clk) begin
    if (queue_push) begin
      queue_entry[queue_wr] <= bypass_push ? emit_bypass_beat :
          {fetch_header, fetch_last, fetch_rec};
    end
  end

  assign coin_lst_valid = (queue_count != 2'd0);
  assign coin_lst_first = queue_entry[queue_rd][ENTRY_W-1];
  assign coin_lst_last = queue_entry[queue_rd][ENTRY_W-2];
  assign coin_lst_rec = queue_entry[queue_rd][MFB_REC_W-1:0];
  assign emit_idle = !reading && !fetch_valid && (queue_count == 2'd0);

endmodule

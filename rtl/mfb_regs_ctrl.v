// Bank swaps, the drain after the enable is cleared, and the interrupt status.
// A swap flips the bank for new block sets at once and stays pending until every block set
// of the old bank has sent its list. The drain waits for every unit to stay idle, flushes the
// clustering, waits again and then raises idle. Once the units ahead of the coincidence stage
// have settled, the drain also tells that stage to judge the lists it still holds, and the
// flush waits for that point.
module mfb_regs_ctrl (
    clk,
    rst_n,
    regs_enable,
    regs_enable_rise,
    regs_swap_request,
    regs_irq_clear,
    regs_irq_enable,
    regs_bank_next,
    regs_swap_pending,
    regs_idle,
    regs_flush,
    regs_coin_drain,
    regs_irq_status,
    irq,
    ingest_bset_start,
    ingest_bset_bank,
    ingest_bank_next,
    out_set_done,
    out_set_bank,
    out_irq_list,
    clus_flush_done,
    ingest_idle,
    ctx_idle,
    dec_idle,
    norm_idle,
    clus_idle,
    topk_idle,
    coin_idle,
    out_idle,
    ctx_cnt_axi_err,
    time_cnt_gap,
    out_cnt_list_drop,
    out_cnt_trig_drop,
    out_cnt_axi_err
);

  localparam IRQ_W = 6;
  localparam IRQ_LIST_BIT = 0;
  localparam IRQ_LIST_DROP_BIT = 1;
  localparam IRQ_TRIG_DROP_BIT = 2;
  localparam IRQ_ERROR_BIT = 3;
  localparam IRQ_GAP_BIT = 4;
  localparam IRQ_IDLE_BIT = 5;
  localparam SETS_W = 8;

  // Drain sequence after the enable is cleared
  localparam [1:0] DRAIN_RUN = 2'd0;
  localparam [1:0] DRAIN_WAIT = 2'd1;
  localparam [1:0] DRAIN_FLUSH = 2'd2;
  localparam [1:0] DRAIN_LAST = 2'd3;

  input wire clk;
  input wire rst_n;

  // From the register file
  input wire regs_enable;
  input wire regs_enable_rise;
  input wire regs_swap_request;
  input wire [IRQ_W-1:0] regs_irq_clear;
  input wire [IRQ_W-1:0] regs_irq_enable;

  output reg regs_bank_next;
  output reg regs_swap_pending;
  output reg regs_idle;
  output reg regs_flush;
  output reg regs_coin_drain;
  output reg [IRQ_W-1:0] regs_irq_status;
  output wire irq;

  // Block sets and drain
  input wire ingest_bset_start;
  input wire ingest_bset_bank;
  input wire ingest_bank_next;
  input wire out_set_done;
  input wire out_set_bank;
  input wire out_irq_list;
  input wire clus_flush_done;
  input wire ingest_idle;
  input wire ctx_idle;
  input wire dec_idle;
  input wire norm_idle;
  input wire clus_idle;
  input wire topk_idle;
  input wire coin_idle;
  input wire out_idle;

  // Interrupt events
  input wire ctx_cnt_axi_err;
  input wire time_cnt_gap;
  input wire out_cnt_list_drop;
  input wire out_cnt_trig_drop;
  input wire out_cnt_axi_err;

  reg [SETS_W-1:0] sets_open[0:1];
  reg [1:0] drain_state;

  // Bank swaps
  // The ingest reports every set it opens with the bank it gave the set, and shows the bank
  // that it gives new sets. A swap settles once the ingest shows the new bank and every set of
  // the old one, including one reported in this clock, has sent its list.
  wire old_bank = !regs_bank_next;
  wire set_opened_old = ingest_bset_start && (ingest_bset_bank == old_bank);
  wire [SETS_W-1:0] old_sets = sets_open[old_bank];

  wire [1:0] set_opened = {
    ingest_bset_start && ingest_bset_bank, ingest_bset_start && !ingest_bset_bank
  };
  wire [1:0] set_done = {out_set_done && out_set_bank, out_set_done && !out_set_bank};
  integer bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_bank_next <= 1'b0;
      regs_swap_pending <= 1'b0;
      sets_open[0] <= {SETS_W{1'b0}};
      sets_open[1] <= {SETS_W{1'b0}};
    end else begin
      for (bank = 0; bank < 2; bank = bank + 1) begin
        sets_open[bank] <= sets_open[bank] + {{(SETS_W - 1) {1'b0}}, set_opened[bank]} -
            {{(SETS_W - 1) {1'b0}}, set_done[bank]};
      end

      if (regs_swap_request && !regs_swap_pending) begin
        regs_bank_next <= !regs_bank_next;
        regs_swap_pending <= !regs_idle;
      end else if (regs_swap_pending && (ingest_bank_next == regs_bank_next) &&
                   old_sets == {SETS_W{1'b0}} && !set_opened_old) begin
        regs_swap_pending <= 1'b0;
      end
    end
  end

  // Drain, flush and idle
  wire front_idle = ingest_idle && ctx_idle && dec_idle && norm_idle;
  wire back_idle = clus_idle && topk_idle && coin_idle && out_idle;
  wire ahead_idle = front_idle && clus_idle && topk_idle;
  reg  idle_event;

  // Every unit must report idle for a few clocks in a row, so that a hand-over between two
  // units in the clock of a check is never taken for an empty pipeline.
  localparam SETTLE_CLOCKS = 4;
  reg [2:0] settle;
  wire settled = (settle == SETTLE_CLOCKS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle <= 3'd0;
    end else if (!(front_idle && back_idle) || clus_flush_done || regs_flush) begin
      settle <= 3'd0;
    end else if (!settled) begin
      settle <= settle + 3'd1;
    end
  end

  // The coincidence stage holds lists until its drain, so it stays out of this count. It
  // starts only once the drain has begun, because a header can still be taken in the clock
  // of the clearing write.
  reg [2:0] ahead_settle;
  wire ahead_settled = (ahead_settle == SETTLE_CLOCKS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_settle <= 3'd0;
    end else if (!ahead_idle || drain_state == DRAIN_RUN) begin
      ahead_settle <= 3'd0;
    end else if (!ahead_settled) begin
      ahead_settle <= ahead_settle + 3'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_idle <= 1'b1;
      regs_flush <= 1'b0;
      regs_coin_drain <= 1'b0;
      drain_state <= DRAIN_RUN;
      idle_event <= 1'b0;
    end else begin
      idle_event <= 1'b0;
      if (regs_enable_rise) begin
        regs_idle <= 1'b0;
        regs_flush <= 1'b0;
        regs_coin_drain <= 1'b0;
        drain_state <= DRAIN_RUN;
      end else begin
        if (drain_state != DRAIN_RUN && ahead_settled) begin
          regs_coin_drain <= 1'b1;
        end
        case (drain_state)
          DRAIN_RUN: begin
            if (!regs_enable && !regs_idle) begin
              drain_state <= DRAIN_WAIT;
            end
          end
          // The coincidence drain point must come first, so that the flush lists are judged
          // right after their own passes.
          DRAIN_WAIT: begin
            if (settled && regs_coin_drain) begin
              regs_flush  <= 1'b1;
              drain_state <= DRAIN_FLUSH;
            end
          end
          DRAIN_FLUSH: begin
            if (clus_flush_done) begin
              regs_flush  <= 1'b0;
              drain_state <= DRAIN_LAST;
            end
          end
          default: begin
            if (settled) begin
              regs_idle <= 1'b1;
              regs_coin_drain <= 1'b0;
              idle_event <= 1'b1;
              drain_state <= DRAIN_RUN;
            end
          end
        endcase
      end
    end
  end

  // Interrupts
  wire [IRQ_W-1:0] irq_set;
  assign irq_set[IRQ_LIST_BIT] = out_irq_list;
  assign irq_set[IRQ_LIST_DROP_BIT] = out_cnt_list_drop;
  assign irq_set[IRQ_TRIG_DROP_BIT] = out_cnt_trig_drop;
  assign irq_set[IRQ_ERROR_BIT] = ctx_cnt_axi_err || out_cnt_axi_err;
  assign irq_set[IRQ_GAP_BIT] = time_cnt_gap;
  assign irq_set[IRQ_IDLE_BIT] = idle_event;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_status <= {IRQ_W{1'b0}};
    end else begin
      regs_irq_status <= (regs_irq_status & ~regs_irq_clear) | irq_set;
    end
  end

  assign irq = |(regs_irq_status & regs_irq_enable);

endmodule

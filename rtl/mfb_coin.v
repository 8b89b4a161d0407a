// Cross-beam coincidence between top-K and the ring writer. With the mode off, lists pass
// through a two-entry skid buffer unchanged.
module mfb_coin (
    clk,
    rst_n,
    regs_coin_mode,
    regs_coin_veto,
    regs_coin_time,
    regs_coin_trial,
    regs_coin_beams,
    regs_active_beams,
    regs_idle,
    regs_coin_drain,
    topk_lst_valid,
    topk_lst_ready,
    topk_lst_rec,
    topk_lst_first,
    topk_lst_last,
    coin_lst_valid,
    coin_lst_ready,
    coin_lst_rec,
    coin_lst_first,
    coin_lst_last,
    coin_trg_valid,
    coin_trg_rec,
    coin_trg_bank,
    coin_trg_veto,
    coin_cnt_flag,
    coin_cnt_drop,
    coin_cnt_partial,
    coin_idle
);

  `include "mfb_defs.vh"

  input wire clk;
  input wire rst_n;

  // Configuration
  input wire [1:0] regs_coin_mode;
  input wire regs_coin_veto;
  input wire [MFB_COIN_TIME_W-1:0] regs_coin_time;
  input wire [MFB_COIN_TRIAL_W-1:0] regs_coin_trial;
  input wire [MFB_COIN_BEAMS_W-1:0] regs_coin_beams;
  input wire [MFB_COIN_BEAMS_W-1:0] regs_active_beams;
  input wire regs_idle;
  input wire regs_coin_drain;

  // Lists from top-K
  input wire topk_lst_valid;
  output wire topk_lst_ready;
  input wire [MFB_REC_W-1:0] topk_lst_rec;
  input wire topk_lst_first;
  input wire topk_lst_last;

  // Lists to the ring writer
  output wire coin_lst_valid;
  input wire coin_lst_ready;
  output wire [MFB_REC_W-1:0] coin_lst_rec;
  output wire coin_lst_first;
  output wire coin_lst_last;

  // Triggers of the arriving list
  output wire coin_trg_valid;
  output wire [MFB_TRIG_W-1:0] coin_trg_rec;
  output wire coin_trg_bank;
  output wire coin_trg_veto;

  // Counter events and status
  output wire [MFB_COIN_COUNT_W-1:0] coin_cnt_flag;
  output wire [MFB_COIN_COUNT_W-1:0] coin_cnt_drop;
  output wire coin_cnt_partial;
  output wire coin_idle;

  localparam SKID_W = MFB_REC_W + 2;

  wire coin_on = (regs_coin_mode != MFB_COIN_MODE_OFF);

  // Ports open one clock after reset
  reg  coin_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coin_live <= 1'b0;
    end else begin
      coin_live <= 1'b1;
    end
  end

  // ------------------------------------------------------------------
  // Pass-through with the mode off
  // ------------------------------------------------------------------

  reg skid_main_valid;
  reg [SKID_W-1:0] skid_main;
  reg skid_spare_valid;
  reg [SKID_W-1:0] skid_spare;

  wire skid_ready = coin_live && !skid_spare_valid;
  wire skid_take = topk_lst_valid && !coin_on && skid_ready;
  wire skid_give = skid_main_valid && coin_lst_ready;
  wire skid_shift = skid_give || !skid_main_valid;
  wire [SKID_W-1:0] skid_in = {topk_lst_first, topk_lst_last, topk_lst_rec};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_main_valid  <= 1'b0;
      skid_spare_valid <= 1'b0;
    end else if (skid_shift) begin
      skid_main_valid  <= skid_spare_valid || skid_take;
      skid_spare_valid <= 1'b0;
    end else if (skid_take) begin
      skid_spare_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (skid_shift) begin
      skid_main <= skid_spare_valid ? skid_spare : skid_in;
    end else if (skid_take) begin
      skid_spare <= skid_in;
    end
  end

  // ------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------

  assign topk_lst_ready = !coin_on && skid_ready;
  assign coin_lst_valid = skid_main_valid;
  assign coin_lst_first = skid_main[SKID_W-1];
  assign coin_lst_last = skid_main[SKID_W-2];
  assign coin_lst_rec = skid_main[MFB_REC_W-1:0];

  assign coin_trg_valid = 1'b0;
  assign coin_trg_rec = {MFB_TRIG_W{1'b0}};
  assign coin_trg_bank = 1'b0;
  assign coin_trg_veto = 1'b0;
  assign coin_cnt_flag = {MFB_COIN_COUNT_W{1'b0}};
  assign coin_cnt_drop = {MFB_COIN_COUNT_W{1'b0}};
  assign coin_cnt_partial = 1'b0;
  assign coin_idle = !skid_main_valid && !skid_spare_valid;

  wire unused_inputs = ^{
    regs_coin_veto,
    regs_coin_time,
    regs_coin_trial,
    regs_coin_beams,
    regs_active_beams,
    regs_idle,
    regs_coin_drain
  };

endmodule

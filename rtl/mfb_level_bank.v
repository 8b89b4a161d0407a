// Per-level series state in two context banks
//
// Every level of each context bank holds one state word, at bit FIRST_BIT of the level's part of the
// series record. The context manager loads it beat by beat and reads it back for the writeback, one
// clock after the beat address. A
// slot replaces its own level's word, a gap or seed block clears every level of its bank on its
// first slot, and the bank retires one clock after the series' last slot.
module mfb_level_bank (
    clk,
    rst_n,
    bank_slot_valid,
    bank_slot_bank,
    bank_slot_level,
    bank_slot_last,
    bank_slot_clear,
    bank_slot_next,
    ctx_ld_valid,
    ctx_ld_bank,
    ctx_ld_beat,
    ctx_ld_data,
    ctx_wb_valid,
    ctx_wb_bank,
    ctx_wb_beat,
    bank_state_all,
    bank_wb_data,
    bank_retire_valid,
    bank_retire_bank
);

  `include "mfb_defs.vh"

  parameter STATE_W = 32;
  parameter LEVEL_BEATS = 1;
  parameter FIRST_BEAT = 0;
  parameter FIRST_BIT = 0;

  localparam ENTRIES = 2 * MFB_LEVELS;
  localparam LEVEL_REC_W = LEVEL_BEATS * MFB_CTX_DATA_W;

  input wire clk;
  input wire rst_n;

  // slot updates
  input wire bank_slot_valid;
  input wire bank_slot_bank;
  input wire [MFB_LEVEL_W-1:0] bank_slot_level;
  input wire bank_slot_last;
  input wire bank_slot_clear;
  input wire [STATE_W-1:0] bank_slot_next;

  // context load and writeback
  input wire ctx_ld_valid;
  input wire ctx_ld_bank;
  input wire [MFB_CTX_BEAT_W-1:0] ctx_ld_beat;
  input wire [MFB_CTX_DATA_W-1:0] ctx_ld_data;
  input wire ctx_wb_valid;
  input wire ctx_wb_bank;
  input wire [MFB_CTX_BEAT_W-1:0] ctx_wb_beat;

  // state and writeback out
  output wire [ENTRIES*STATE_W-1:0] bank_state_all;
  output reg [MFB_CTX_DATA_W-1:0] bank_wb_data;
  output reg bank_retire_valid;
  output reg bank_retire_bank;

  wire [ENTRIES*MFB_CTX_DATA_W-1:0] wb_parts;

  genvar entry;
  genvar beat;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam [0:0] ENTRY_BANK = entry >= MFB_LEVELS;
      localparam ENTRY_LEVEL_INT = entry % MFB_LEVELS;
      localparam [MFB_LEVEL_W-1:0] ENTRY_LEVEL = ENTRY_LEVEL_INT[MFB_LEVEL_W-1:0];
      localparam ENTRY_BEAT = FIRST_BEAT + ENTRY_LEVEL_INT * LEVEL_BEATS;

      reg [STATE_W-1:0] state_q;
      wire [LEVEL_REC_W-1:0] state_rec = {{(LEVEL_REC_W - STATE_W) {1'b0}}, state_q} << FIRST_BIT;
      // Only the word's own bits of the loaded beats are kept
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LEVEL_REC_W-1:0] load_rec;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [STATE_W-1:0] load_next = load_rec[FIRST_BIT+:STATE_W];
      wire [LEVEL_BEATS-1:0] load_hit;
      wire [LEVEL_BEATS*MFB_CTX_DATA_W-1:0] wb_beats;
      reg [MFB_CTX_DATA_W-1:0] wb_entry;
      integer beat_index;

      wire update_en = bank_slot_valid && (bank_slot_bank == ENTRY_BANK) &&
          (bank_slot_level == ENTRY_LEVEL);
      wire clear_en = bank_slot_clear && (bank_slot_bank == ENTRY_BANK);

      // Beats of this level in the record
      for (beat = 0; beat < LEVEL_BEATS; beat = beat + 1) begin : g_beat
        localparam BEAT_LSB = beat * MFB_CTX_DATA_W;
        localparam BEAT_INT = ENTRY_BEAT + beat;
        localparam [MFB_CTX_BEAT_W-1:0] BEAT_NUMBER = BEAT_INT[MFB_CTX_BEAT_W-1:0];
        wire wb_hit = (ctx_wb_bank == ENTRY_BANK) && (ctx_wb_beat == BEAT_NUMBER);

        assign load_hit[beat] = ctx_ld_valid && (ctx_ld_bank == ENTRY_BANK) &&
            (ctx_ld_beat == BEAT_NUMBER);
        assign wb_beats[BEAT_LSB+:MFB_CTX_DATA_W] = wb_hit ? state_rec[BEAT_LSB+:MFB_CTX_DATA_W] :
            {MFB_CTX_DATA_W{1'b0}};
        assign load_rec[BEAT_LSB+:MFB_CTX_DATA_W] = load_hit[beat] ? ctx_ld_data :
            state_rec[BEAT_LSB+:MFB_CTX_DATA_W];
      end

      always @* begin
        wb_entry = {MFB_CTX_DATA_W{1'b0}};
        for (beat_index = 0; beat_index < LEVEL_BEATS; beat_index = beat_index + 1) begin
          wb_entry = wb_entry | wb_beats[beat_index*MFB_CTX_DATA_W+:MFB_CTX_DATA_W];
        end
      end

      assign wb_parts[entry*MFB_CTX_DATA_W+:MFB_CTX_DATA_W] = wb_entry;

      // A slot wins over a clear, and both over a load
      always @(posedge clk) begin
        if (update_en) begin
          state_q <= bank_slot_next;
        end else if (clear_en) begin
          state_q <= {STATE_W{1'b0}};
        end else if (|load_hit) begin
          state_q <= load_next;
        end
      end

      assign bank_state_all[entry*STATE_W+:STATE_W] = state_q;
    end
  endgenerate

  // Writeback read
  reg [MFB_CTX_DATA_W-1:0] wb_next;
  integer entry_part;

  always @* begin
    wb_next = {MFB_CTX_DATA_W{1'b0}};
    for (entry_part = 0; entry_part < ENTRIES; entry_part = entry_part + 1) begin
      wb_next = wb_next | wb_parts[entry_part*MFB_CTX_DATA_W+:MFB_CTX_DATA_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_wb_data <= {MFB_CTX_DATA_W{1'b0}};
    end else begin
      bank_wb_data <= ctx_wb_valid ? wb_next : {MFB_CTX_DATA_W{1'b0}};
    end
  end

  // Retire once the last slot has updated its level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_retire_valid <= 1'b0;
      bank_retire_bank  <= 1'b0;
    end else begin
      bank_retire_valid <= bank_slot_valid && bank_slot_last;
      bank_retire_bank  <= bank_slot_bank;
    end
  end

endmodule

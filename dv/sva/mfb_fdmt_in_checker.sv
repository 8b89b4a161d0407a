// FDMT input checks: the always-ready stream, FIFO slots, the channel handshake and the mask banks
module mfb_fdmt_in_checker (
    clk,
    rst_n,
    s_axis_spec_tready,
    in_mask_bank,
    in_swap_pending,
    in_swap_valid,
    in_ch_valid,
    in_ch_ready,
    in_ch_value,
    in_ch_first,
    in_ch_last,
    in_spec_beam,
    in_spec_index,
    in_spec_restart,
    in_new_valid,
    in_new_restart,
    in_idle,
    used,
    alloc_slot,
    free_slot,
    fetch_slot,
    slot_complete,
    rx_open,
    rx_slot,
    rx_count,
    admit,
    close,
    beat_write,
    fetch_go,
    buf_count,
    swap_flip,
    mask_zero,
    mask_one
);

  `include "mfb_fdmt_defs.vh"

  localparam int BW = FDMT_BEAM_W;
  localparam int SLOTS = FDMT_BEAMS + 1;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int USED_W = $clog2(SLOTS + 1);
  localparam int COUNT_W = $clog2(FDMT_SPEC_BEATS) + 1;

  input logic clk;
  input logic rst_n;
  input logic s_axis_spec_tready;
  input logic in_mask_bank;
  input logic in_swap_pending;
  input logic in_swap_valid;
  input logic in_ch_valid;
  input logic in_ch_ready;
  input logic [7:0] in_ch_value;
  input logic in_ch_first;
  input logic in_ch_last;
  input logic [BW-1:0] in_spec_beam;
  input logic [63:0] in_spec_index;
  input logic in_spec_restart;
  input logic in_new_valid;
  input logic in_new_restart;
  input logic in_idle;
  input logic [USED_W-1:0] used;
  input logic [SLOT_W-1:0] alloc_slot;
  input logic [SLOT_W-1:0] free_slot;
  input logic [SLOT_W-1:0] fetch_slot;
  input logic [SLOTS-1:0] slot_complete;
  input logic rx_open;
  input logic [SLOT_W-1:0] rx_slot;
  input logic [COUNT_W-1:0] rx_count;
  input logic admit;
  input logic close;
  input logic beat_write;
  input logic fetch_go;
  input logic [1:0] buf_count;
  input logic swap_flip;
  input logic [FDMT_CHANNELS-1:0] mask_zero;
  input logic [FDMT_CHANNELS-1:0] mask_one;

  // Nothing is checked until a first reset has been seen
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // The stream never waits out of reset. Both sides are sampled, so a reset released at a clock
  // edge is seen alike on both.
  assert property (disable iff (!reset_seen) s_axis_spec_tready == rst_n)
  else $error("spectrum stream ready is %0b with reset %0b", s_axis_spec_tready, rst_n);

  // FIFO slots: allocated in ring order from the free slot, complete only while allocated
  wire [SLOT_W-1:0] after_free = (int'(free_slot) == SLOTS - 1) ? '0 : free_slot + 1'b1;
  wire [USED_W-1:0] ahead = USED_W'((int'(alloc_slot) - int'(free_slot) + SLOTS) % SLOTS);

  assert property (used <= SLOTS)
  else $error("%0d FIFO slots in use", used);

  assert property (used == SLOTS ? alloc_slot == free_slot : ahead == used)
  else $error("FIFO slot pointers %0d and %0d disagree with %0d in use", alloc_slot, free_slot, used);

  assert property (admit |-> used != SLOTS)
  else $error("spectrum admitted into a full FIFO");

  assert property (rx_open |-> used != 0 && !slot_complete[rx_slot])
  else $error("spectrum open in slot %0d that is complete or free", rx_slot);

  assert property (beat_write |-> rx_open && rx_count < FDMT_SPEC_BEATS)
  else $error("data beat written with no open spectrum or past its last beat");

  assert property (close |-> rx_open)
  else $error("spectrum closed with none open");

  assert property (alloc_slot < SLOTS && free_slot < SLOTS && fetch_slot < SLOTS)
  else $error("FIFO slot pointers %0d, %0d and %0d past the last slot", alloc_slot, free_slot, fetch_slot);

  assert property (fetch_go |-> slot_complete[fetch_slot] && (fetch_slot == free_slot || fetch_slot == after_free))
  else $error("beat fetched from slot %0d, free slot %0d", fetch_slot, free_slot);

  assert property (buf_count <= 2)
  else $error("beat buffer holds %0d beats", buf_count);

  // Channels to the tree
  assert property (in_ch_valid && !in_ch_ready |=> in_ch_valid && $stable(in_ch_value) &&
                   $stable(in_ch_first) && $stable(in_ch_last))
  else $error("channel changed before the tree took it");

  assert property (in_ch_valid && in_ch_first |-> in_spec_beam < FDMT_BEAMS)
  else $error("spectrum of beam %0d handed to the tree", in_spec_beam);

  int channels_out;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) channels_out <= 0;
    else if (in_ch_valid && in_ch_ready) channels_out <= in_ch_last ? 0 : channels_out + 1;
  end

  assert property (in_ch_valid |-> in_ch_first == (channels_out == 0) &&
                   in_ch_last == (channels_out == FDMT_CHANNELS - 1))
  else $error("channel %0d of a spectrum marked first %0b last %0b", channels_out, in_ch_first, in_ch_last);

  // The descriptor stays with the spectrum for all of its channels
  logic [BW-1:0] beam_held;
  logic [63:0] index_held;
  logic restart_held;
  always_ff @(posedge clk) begin
    if (in_ch_valid && in_ch_ready && in_ch_first) begin
      beam_held <= in_spec_beam;
      index_held <= in_spec_index;
      restart_held <= in_spec_restart;
    end
  end

  assert property (in_ch_valid && channels_out != 0 |-> in_spec_beam == beam_held &&
                   in_spec_index == index_held && in_spec_restart == restart_held)
  else $error("spectrum descriptor changed inside a spectrum");

  assert property (in_idle |-> !in_ch_valid && used == 0 && !rx_open)
  else $error("input unit idle with a spectrum held");

  // Mask banks: the active bank changes only by a swap, and a swap ends the pending state
  logic [FDMT_CHANNELS-1:0] active_last;
  logic bank_last;
  always_ff @(posedge clk) begin
    active_last <= in_mask_bank ? mask_one : mask_zero;
    bank_last <= in_mask_bank;
  end

  assert property (!$past(swap_flip) |-> in_mask_bank == bank_last &&
                   (in_mask_bank ? mask_one : mask_zero) == active_last)
  else $error("active mask bank changed without a swap");

  assert property (swap_flip |=> !in_swap_pending && in_mask_bank != bank_last)
  else $error("swap took effect without flipping the bank and leaving the pending state");

  assert property (in_swap_valid |-> !$past(in_swap_pending))
  else $error("swap boundary fixed while a swap was pending");

  // Cover points: a full FIFO, a swap landing under traffic, a spectrum ended early
  cover property (admit && used == SLOTS - 1);
  cover property (swap_flip && admit);
  cover property (close && rx_count != FDMT_SPEC_BEATS && !beat_write);

endmodule

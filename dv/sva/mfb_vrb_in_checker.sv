// Intake checks: stream opening, FIFO places, handshakes towards the writer and frame state
module mfb_vrb_in_checker (
    clk,
    rst_n,
    s_axis_volt_tvalid,
    s_axis_volt_tready,
    in_beam_live,
    in_beam_newest,
    in_beam_start,
    in_beam_prev,
    in_acc_valid,
    in_acc_beam,
    in_acc_fresh,
    in_acc_shift,
    in_drop_valid,
    in_pkt_valid,
    wr_pkt_ready,
    in_pkt_beam,
    in_pkt_channel,
    in_pkt_frame,
    in_pkt_restarts,
    in_beat_valid,
    wr_beat_ready,
    in_beat_data,
    in_beat_last,
    in_cnt_framing,
    slot_used,
    slot_complete,
    slot_taken,
    alloc_slot,
    read_slot,
    rx_slot,
    hdr_keep,
    drop_kept,
    read_go
);

`include "mfb_vrb_defs.vh"

  localparam int FW = VRB_FRAME_W;
  localparam int BW = VRB_BEAM_W;
  localparam int CW = VRB_CHANNEL_W;
  localparam int RW = VRB_RESTARTS_W;

  input logic clk;
  input logic rst_n;
  input logic s_axis_volt_tvalid;
  input logic s_axis_volt_tready;
  input logic [VRB_BEAMS-1:0] in_beam_live;
  input logic [VRB_BEAMS*FW-1:0] in_beam_newest;
  input logic [VRB_BEAMS*FW-1:0] in_beam_start;
  input logic [VRB_BEAMS*FW-1:0] in_beam_prev;
  input logic in_acc_valid;
  input logic [BW-1:0] in_acc_beam;
  input logic in_acc_fresh;
  input logic [1:0] in_acc_shift;
  input logic in_drop_valid;
  input logic in_pkt_valid;
  input logic wr_pkt_ready;
  input logic [BW-1:0] in_pkt_beam;
  input logic [CW-1:0] in_pkt_channel;
  input logic [FW-1:0] in_pkt_frame;
  input logic [RW-1:0] in_pkt_restarts;
  input logic in_beat_valid;
  input logic wr_beat_ready;
  input logic [127:0] in_beat_data;
  input logic in_beat_last;
  input logic [1:0] in_cnt_framing;
  input logic [1:0] slot_used;
  input logic [1:0] slot_complete;
  input logic [1:0] slot_taken;
  input logic alloc_slot;
  input logic read_slot;
  input logic rx_slot;
  input logic hdr_keep;
  input logic drop_kept;
  input logic read_go;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Stream opening
  int edges_out_of_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges_out_of_reset <= 0;
    else if (edges_out_of_reset < 2) edges_out_of_reset <= edges_out_of_reset + 1;
  end

  assert property (s_axis_volt_tready == (edges_out_of_reset == 2))
  else $error("voltage stream ready is %0b %0d edges after reset", s_axis_volt_tready, edges_out_of_reset);

  // FIFO places
  assert property ((slot_complete & ~slot_used) == 2'b00 && (slot_taken & ~slot_complete) == 2'b00)
  else $error("a FIFO place is complete or taken without being held");

  assert property (hdr_keep |-> !slot_used[alloc_slot])
  else $error("packet kept into a held FIFO place");

  assert property (drop_kept |-> slot_used[rx_slot] && !slot_complete[rx_slot])
  else $error("short packet dropped from a place it does not hold");

  assert property (read_go |-> slot_used[read_slot] && slot_complete[read_slot])
  else $error("FIFO read from a place with no complete packet");

  assert property (!(hdr_keep && drop_kept))
  else $error("a place was kept and dropped in one clock");

  // Towards the writer
  assert property (in_pkt_valid && !wr_pkt_ready |=>
                   in_pkt_valid && $stable(in_pkt_beam) && $stable(in_pkt_channel) &&
                   $stable(in_pkt_frame) && $stable(in_pkt_restarts))
  else $error("packet descriptor changed before it was taken");

  assert property (in_beat_valid && !wr_beat_ready |=> in_beat_valid && $stable(in_beat_data) &&
                   $stable(in_beat_last))
  else $error("data beat changed before it was taken");

  int beats_out;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beats_out <= 0;
    else if (in_beat_valid && wr_beat_ready) beats_out <= in_beat_last ? 0 : beats_out + 1;
  end

  assert property (in_beat_valid |-> in_beat_last == (beats_out == VRB_DATA_BEATS - 1))
  else $error("last beat marked on beat %0d of a packet", beats_out);

  // Events
  assert property (!(in_acc_valid && in_drop_valid))
  else $error("a header and a short drop reached the writer in one clock");

  assert property (in_acc_valid && in_acc_fresh |-> in_acc_shift == 2'd0)
  else $error("a fresh start also moved the newest frame");

  assert property (in_cnt_framing != 2'd3)
  else $error("three framing errors in one clock");

  // Frame state: the start never passes the newest frame, which only a fresh start moves back
  for (genvar beam = 0; beam < VRB_BEAMS; beam++) begin : g_beam
    wire [FW-1:0] newest = in_beam_newest[beam*FW+:FW];
    wire [FW-1:0] start = in_beam_start[beam*FW+:FW];
    wire [FW-1:0] prev = in_beam_prev[beam*FW+:FW];
    wire fresh = in_acc_valid && in_acc_fresh && (in_acc_beam == BW'(beam));

    assert property (in_beam_live[beam] |-> newest >= start && prev == newest - 1'b1)
    else $error("beam %0d frame state newest %0d start %0d prev %0d", beam, newest, start, prev);

    // $past of these wide generate nets gave wrong values in the Verilator model, so the last
    // value is kept here
    logic [FW-1:0] newest_last;
    logic live_last;
    always_ff @(posedge clk) begin
      newest_last <= newest;
      live_last <= in_beam_live[beam];
    end

    assert property (in_beam_live[beam] && live_last && !fresh |-> newest >= newest_last)
    else $error("beam %0d newest frame went back without a fresh start", beam);
  end

endmodule

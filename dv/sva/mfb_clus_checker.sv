// Clustering checks: candidate FIFO credit and occupancy, output handshake, table state
module mfb_clus_checker (
    clk,
    rst_n,
    time_ev_valid,
    clus_fifo_free,
    clus_out_valid,
    clus_out_ready,
    clus_out_rec,
    clus_out_end,
    clus_flush_done,
    clus_idle,
    fifo_ram_count,
    fifo_out_count,
    fifo_read_pending,
    fifo_pop,
    table_valid,
    table_closing,
    table_early,
    table_commit_target,
    table_load_valid,
    table_load_index,
    carry_count,
    carry_write
);

`include "mfb_defs.vh"

  localparam int OPEN = MFB_OPEN;
  localparam int DEPTH = 64;

  input logic clk;
  input logic rst_n;
  input logic time_ev_valid;
  input logic [6:0] clus_fifo_free;
  input logic clus_out_valid;
  input logic clus_out_ready;
  input logic [MFB_REC_W-1:0] clus_out_rec;
  input logic clus_out_end;
  input logic clus_flush_done;
  input logic clus_idle;
  input logic [6:0] fifo_ram_count;
  input logic [1:0] fifo_out_count;
  input logic fifo_read_pending;
  input logic fifo_pop;
  input logic [OPEN-1:0] table_valid;
  input logic [OPEN-1:0] table_closing;
  input logic [OPEN-1:0] table_early;
  input logic [OPEN-1:0] table_commit_target;
  input logic table_load_valid;
  input logic [5:0] table_load_index;
  input logic [6:0] carry_count;
  input logic carry_write;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [7:0] held;
  assign held = fifo_ram_count + fifo_out_count + fifo_read_pending;

  // candidate FIFO
  write_needs_credit :
  assert property (time_ev_valid |-> clus_fifo_free != 0)
  else $error("a bundle was written into a full candidate FIFO");

  never_overflows :
  assert property (held <= DEPTH)
  else $error("the candidate FIFO holds %0d bundles", held);

  free_matches_occupancy :
  assert property (clus_fifo_free == DEPTH - held)
  else $error("free count %0d with %0d bundles held", clus_fifo_free, held);

  occupancy_follows_transfers :
  assert property (##1 held == $past(held) + $past(time_ev_valid) - $past(fifo_pop))
  else $error("the FIFO occupancy changed without a matching write or read");

  output_queue_bounded :
  assert property (fifo_out_count + fifo_read_pending <= 2)
  else $error("the FIFO output registers are overfilled");

  // output handshake
  out_valid_holds :
  assert property (clus_out_valid && !clus_out_ready |=> clus_out_valid)
  else $error("clus_out_valid dropped before it was accepted");

  out_data_holds :
  assert property (clus_out_valid && !clus_out_ready |=> $stable(clus_out_rec) && $stable(clus_out_end))
  else $error("the record on clus_out changed while it waited");

  out_type_matches :
  assert property (clus_out_valid |-> clus_out_rec[MFB_REC_TYPE_LSB+:8] ==
                   (clus_out_end ? MFB_REC_TYPE_HEADER : MFB_REC_TYPE_CAND))
  else $error("clus_out_end disagrees with the record type");

  // table state: an index is open, closing or free
  one_state_per_index :
  assert property ((table_valid & table_closing) == '0)
  else $error("an index is both open and closing");

  early_only_closing :
  assert property ((table_early & ~table_closing) == '0)
  else $error("an early-close mark on an index that is not closing");

  commit_one_target :
  assert property ($onehot0(table_commit_target))
  else $error("one update wrote several entries");

  commit_never_overwrites :
  assert property ((table_commit_target & table_closing) == '0)
  else $error("an update wrote over an entry that is still draining");

  reload_into_free :
  assert property (table_load_valid |-> !table_valid[table_load_index] && !table_closing[table_load_index])
  else $error("a carried entry was reloaded over an occupied index");

  // carry store
  carry_bounded :
  assert property (carry_count <= 64)
  else $error("the beam holds %0d carried entries", carry_count);

  carry_write_has_room :
  assert property (carry_write |-> carry_count < 64)
  else $error("a carry was written into a full beam region");

  // control
  flush_done_pulse :
  assert property (clus_flush_done |=> !clus_flush_done)
  else $error("clus_flush_done lasted more than one clock");

  idle_means_empty :
  assert property (clus_idle |-> held == 0 && table_closing == '0 && !clus_out_valid)
  else $error("clus_idle with work left");

  outputs_known :
  assert property (!$isunknown({clus_out_valid, clus_fifo_free, clus_idle, clus_flush_done}))
  else $error("a control output of the clustering is unknown");

  // coverage of the harder paths
  cover_fifo_full : cover property (clus_fifo_free == 0);
  cover_early : cover property ((table_early & table_closing) != '0);
  cover_carry_full : cover property (carry_count == 64);
  cover_out_stall : cover property (clus_out_valid && !clus_out_ready);

endmodule

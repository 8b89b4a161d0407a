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
    carry_write,
    table_parked,
    table_cand_valid_s2,
    table_link_s2,
    table_fold_left,
    table_fold_step,
    table_fold_pick,
    table_commit,
    table_s1_advance,
    table_pipe_empty,
    table_shift_valid,
    table_trace_valid,
    table_record_count,
    table_record_valid,
    table_retire_valid,
    table_retire_index,
    table_drop_valid,
    table_drop_addr,
    table_write_valid,
    table_write_addr,
    table_skid_valid,
    table_s1_free,
    table_cand_ready,
    table_load_time,
    table_set_base,
    table_cand_load,
    carry_stored,
    carry_reloading,
    trace_record_valid,
    trace_record_fresh,
    trace_record_addr,
    trace_record_count,
    trace_fold_valid,
    trace_owner_write,
    trace_copy_issue,
    trace_owner_addr,
    trace_owner_data,
    trace_copy_resolve,
    trace_resolve_root,
    trace_copy_keep,
    table_cand_valid_s1,
    table_level_s1,
    table_rel_s1,
    table_level_copies,
    table_rel_copies,
    table_pick_copies,
    seq_run,
    seq_quiet,
    seq_flush_req
);

`include "mfb_defs.vh"
`include "mfb_clus_entry.vh"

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
  input logic [OPEN-1:0] table_parked;
  input logic table_cand_valid_s2;
  input logic [OPEN-1:0] table_link_s2;
  input logic [OPEN-1:0] table_fold_left;
  input logic table_fold_step;
  input logic [OPEN-1:0] table_fold_pick;
  input logic table_commit;
  input logic table_s1_advance;
  input logic table_pipe_empty;
  input logic table_shift_valid;
  input logic table_trace_valid;
  input logic [MFB_RECORD_COUNT_W-1:0] table_record_count;
  input logic table_record_valid;
  input logic table_retire_valid;
  input logic [5:0] table_retire_index;
  input logic table_drop_valid;
  input logic [MFB_RECORD_W-1:0] table_drop_addr;
  input logic table_write_valid;
  input logic [MFB_RECORD_W-1:0] table_write_addr;
  input logic table_skid_valid;
  input logic table_s1_free;
  input logic table_cand_ready;
  input logic [MFB_CLUS_TIME_W-1:0] table_load_time;
  input logic [MFB_CLUS_TIME_W-1:0] table_set_base;
  input logic table_cand_load;
  input logic [6:0] carry_stored;
  input logic carry_reloading;
  input logic trace_record_valid;
  input logic trace_record_fresh;
  input logic [MFB_RECORD_W-1:0] trace_record_addr;
  input logic [MFB_RECORD_COUNT_W-1:0] trace_record_count;
  input logic trace_fold_valid;
  input logic trace_owner_write;
  input logic trace_copy_issue;
  input logic [MFB_RECORD_W-1:0] trace_owner_addr;
  input logic [MFB_RECORD_W-1:0] trace_owner_data;
  input logic trace_copy_resolve;
  input logic table_cand_valid_s1;
  input logic [MFB_LEVEL_W-1:0] table_level_s1;
  input logic [MFB_REL_W-1:0] table_rel_s1;
  input logic [8*MFB_LEVEL_W-1:0] table_level_copies;
  input logic [8*MFB_REL_W-1:0] table_rel_copies;
  input logic [4*OPEN-1:0] table_pick_copies;
  input logic trace_resolve_root;
  input logic trace_copy_keep;
  input logic seq_run;
  input logic seq_quiet;
  input logic seq_flush_req;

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

  never_reuses_parked :
  assert property ((table_commit_target & table_parked) == '0)
  else $error("an update wrote over an entry whose fate is still pending in the drain");

  parked_not_open :
  assert property ((table_parked & (table_valid | table_closing)) == '0)
  else $error("a parked index is also open or closing");

  retire_parked_only :
  assert property (table_retire_valid |-> table_parked[table_retire_index])
  else $error("the drain retired an index that was not parked");

  // serial fold: the linked set shrinks by its highest entry each clock down to the target
  fold_within_links :
  assert property (table_cand_valid_s2 |-> (table_fold_left & ~table_link_s2) == '0)
  else $error("the fold holds an entry that the candidate did not link");

  fold_keeps_target :
  assert property (table_cand_valid_s2 && table_link_s2 != '0 |->
                   (table_fold_left & (table_link_s2 & -table_link_s2)) != '0)
  else $error("the fold lost the lowest linked entry");

  fold_step_needs_many :
  assert property (table_fold_step |-> table_cand_valid_s2 && !$onehot0(table_fold_left))
  else $error("a fold step with fewer than two entries left");

  fold_pick_highest :
  assert property (table_cand_valid_s2 |-> (table_fold_left == '0) ? (table_fold_pick == '0) :
                   ($onehot(table_fold_pick) && (table_fold_pick & table_fold_left) != '0 &&
                    (table_fold_left & ~(table_fold_pick | (table_fold_pick - 1'b1))) == '0))
  else $error("the registered pick is not the highest entry left to fold");

  // The table's fan-out copies hold the values of the registers they stand in for
  candidate_copies :
  assert property (table_cand_valid_s1 |-> table_level_copies == {8{table_level_s1}} &&
                   table_rel_copies == {8{table_rel_s1}})
  else $error("a copy of the candidate's level or time differs from the candidate");

  pick_copies :
  assert property (table_cand_valid_s2 |-> table_pick_copies == {4{table_fold_pick}})
  else $error("a copy of the fold pick differs from the pick");

  fold_removes_one :
  assert property (table_fold_step |=> table_cand_valid_s2 &&
                   $countones(table_fold_left) == $countones($past(table_fold_left)) - 1 &&
                   (table_fold_left & ~$past(table_fold_left)) == '0)
  else $error("a fold step did not remove exactly one entry");

  fold_holds_links :
  assert property (table_fold_step |=> $stable(table_link_s2) && (table_link_s2 & ~table_valid) == '0)
  else $error("the linked entries changed or were freed during a fold");

  fold_never_commits :
  assert property (table_fold_step |-> !table_commit && !table_s1_advance)
  else $error("the table committed or advanced in a fold clock");

  commit_after_fold :
  assert property (table_fold_step && $countones(table_fold_left) == 2 |=> table_commit || !table_cand_valid_s2)
  else $error("the last fold step was not followed by the commit");

  fold_bounded :
  assert property (table_s1_advance |=> ##[0:OPEN] !table_fold_step)
  else $error("a fold ran past the table size");

  // skid register in front of the match stage
  ready_from_skid :
  assert property (table_cand_ready == !table_skid_valid)
  else $error("the table's ready does not follow its skid register");

  skid_waits :
  assert property (table_skid_valid && !table_s1_free |=> table_skid_valid)
  else $error("the skid register lost its candidate while the match stage was held");

  skid_empties :
  assert property (table_skid_valid && table_s1_free |=> !table_skid_valid)
  else $error("the skid register kept a candidate that the match stage took");

  // window and trace writes only while no candidate is in the table
  shift_when_empty :
  assert property (table_shift_valid |-> table_pipe_empty && !table_trace_valid)
  else $error("the extent window moved with a candidate in the table");

  trace_when_empty :
  assert property (table_trace_valid |-> table_pipe_empty)
  else $error("a recorded member was delivered with a candidate in the table");

  // the table writes a delivered word one clock after reading its slot
  trace_words_apart :
  assert property (table_trace_valid |=> !table_trace_valid)
  else $error("two recorded members were delivered in consecutive clocks");

  // The table keeps member times as MFB_REL_W-bit offsets from the set's index
  logic signed [MFB_CLUS_TIME_W-1:0] load_offset;
  assign load_offset = table_load_time - table_set_base;

  relative_time_bounded :
  assert property (table_cand_load |->
      load_offset >= -MFB_REL_EARLIEST && load_offset <= MFB_REL_LATEST)
  else $error("a candidate lies %0d raw samples from its set's index", load_offset);

  record_bounded :
  assert property (table_record_count <= MFB_RECORD)
  else $error("the member log holds %0d words", table_record_count);

  record_has_room :
  assert property (table_record_valid |-> table_record_count < MFB_RECORD)
  else $error("a log word was taken from a full log");

  drop_not_written :
  assert property (table_drop_valid && table_write_valid |-> table_drop_addr != table_write_addr)
  else $error("a log word was dropped and written in the same clock");

  drop_below_count :
  assert property (table_drop_valid |-> table_drop_addr < table_record_count)
  else $error("a dropped log word was never taken");

  // owner forest of the member log
  owner_port_shared :
  assert property (trace_record_valid |-> !trace_fold_valid)
  else $error("a log word and a fold both wrote the owner RAM");

  owner_write_before_copy :
  assert property (trace_owner_write |-> !trace_copy_issue)
  else $error("an owner write met a read of the closing pass");

  owner_points_down :
  assert property (trace_owner_write |-> trace_owner_data <= trace_owner_addr)
  else $error("word %0d was given owner %0d above it", trace_owner_addr, trace_owner_data);

  life_starts_fresh :
  assert property (trace_record_valid && trace_record_fresh |->
                   trace_record_addr == trace_record_count - 1'b1)
  else $error("a life started at word %0d, which is not the newest", trace_record_addr);

  // carry store
  carry_bounded :
  assert property (carry_count <= 64)
  else $error("the beam holds %0d carried entries", carry_count);

  carry_count_mirrored :
  assert property (carry_count == carry_stored)
  else $error("the open set's carry count %0d differs from its beam's %0d", carry_count, carry_stored);

  // the carry store's address is chosen by the state, so no carry may be written during a reload
  carry_not_in_reload :
  assert property (carry_write |-> !carry_reloading)
  else $error("a carry was written while the set's carried entries were reloading");

  carry_write_has_room :
  assert property (carry_write |-> carry_count < 64)
  else $error("a carry was written into a full beam region");

  // control
  flush_done_pulse :
  assert property (clus_flush_done |=> !clus_flush_done)
  else $error("clus_flush_done lasted more than one clock");

  // The idle port is registered ahead from the next state, so it must equal its terms now
  idle_is_current :
  assert property (clus_idle == (seq_run && held == 0 && seq_quiet && !clus_out_valid && !seq_flush_req))
  else $error("clus_idle does not match the sequencer, FIFO and table state");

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
  cover_fold_three : cover property (table_fold_step ##1 table_fold_step);
  cover_merge_three : cover property (table_commit && $countones(table_link_s2) >= 3);
  cover_record_full : cover property (table_record_count == MFB_RECORD);
  cover_word_drop : cover property (table_drop_valid);
  cover_trace_write : cover property (table_trace_valid);
  cover_life_folded : cover property (trace_owner_write && !trace_record_valid);
  cover_kept_through_owner : cover property (trace_copy_resolve && !trace_resolve_root && trace_copy_keep);

endmodule

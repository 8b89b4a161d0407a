// Events of each register counter, two bits a counter in address order, shared by the
// register checker and the counter proof
  wire [2*VRB_COUNTERS-1:0] counter_steps = {
    {1'b0, dump_cnt_cut},
    {1'b0, rd_cnt_rd_err},
    {1'b0, wr_cnt_err},
    {1'b0, dump_cnt_state_valid && dump_cnt_state == VRB_STATE_READ_ERROR},
    {1'b0, dump_cnt_state_valid && dump_cnt_state == VRB_STATE_UNWRITTEN},
    {1'b0, dump_cnt_state_valid && dump_cnt_state == VRB_STATE_MISSING},
    {1'b0, dump_cnt_state_valid && dump_cnt_state == VRB_STATE_EXPIRED},
    {1'b0, dump_cnt_state_valid && dump_cnt_state == VRB_STATE_VALID},
    {1'b0, dump_cnt_dump},
    {1'b0, trig_cnt_drop},
    {1'b0, trig_cnt_queued},
    {1'b0, in_cnt_idle},
    in_cnt_framing,
    {1'b0, in_cnt_gap},
    {1'b0, in_cnt_late},
    {1'b0, in_cnt_room},
    {1'b0, wr_cnt_pkt}
  };

+incdir+dv/sva
dv/sva/mfb_fdmt_turn_checker.sv
dv/sva/mfb_fdmt_bind_turn.sv

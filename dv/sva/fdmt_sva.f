+incdir+dv/sva
dv/sva/mfb_fdmt_checker.sv
dv/sva/mfb_fdmt_in_checker.sv
dv/sva/mfb_fdmt_tree_checker.sv
dv/sva/mfb_fdmt_tree_init_checker.sv
dv/sva/mfb_fdmt_tree_merge_checker.sv
dv/sva/mfb_fdmt_turn_checker.sv
dv/sva/mfb_fdmt_sum_checker.sv
dv/sva/mfb_fdmt_out_checker.sv
dv/sva/mfb_fdmt_regs_checker.sv
dv/sva/mfb_fdmt_regs_count_checker.sv
dv/sva/mfb_fdmt_bind_top.sv
dv/sva/mfb_fdmt_bind_in.sv
dv/sva/mfb_fdmt_bind_tree.sv
dv/sva/mfb_fdmt_bind_turn.sv
dv/sva/mfb_fdmt_bind_sum.sv
dv/sva/mfb_fdmt_bind_out.sv
dv/sva/mfb_fdmt_bind_regs.sv

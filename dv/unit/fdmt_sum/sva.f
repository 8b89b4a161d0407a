+incdir+dv/sva
dv/sva/mfb_fdmt_sum_checker.sv
dv/sva/mfb_fdmt_bind_sum.sv

+incdir+dv/sva
dv/sva/mfb_vrb_checker.sv
dv/sva/mfb_vrb_regs_checker.sv
dv/sva/mfb_vrb_in_checker.sv
dv/sva/mfb_vrb_wr_checker.sv
dv/sva/mfb_vrb_rd_checker.sv
dv/sva/mfb_vrb_progress_checker.sv
dv/sva/mfb_vrb_trig_checker.sv
dv/sva/mfb_vrb_trig_sweep_checker.sv
dv/sva/mfb_vrb_dump_checker.sv
dv/sva/mfb_vrb_bind_top.sv
dv/sva/mfb_vrb_bind_regs.sv
dv/sva/mfb_vrb_bind_write.sv
dv/sva/mfb_vrb_bind_rd.sv
dv/sva/mfb_vrb_bind_trig.sv

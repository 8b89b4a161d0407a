+incdir+dv/sva
dv/sva/mfb_vrb_regs_checker.sv
dv/sva/mfb_vrb_bind_regs.sv

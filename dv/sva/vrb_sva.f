+incdir+dv/sva
dv/sva/mfb_vrb_trig_checker.sv
dv/sva/mfb_vrb_trig_sweep_checker.sv
dv/sva/mfb_vrb_dump_checker.sv
dv/sva/mfb_vrb_bind_trig.sv

dv/sva/mfb_fir_checker.sv
dv/sva/mfb_sel_checker.sv
dv/sva/mfb_peak_checker.sv
dv/sva/mfb_bind_filt.sv

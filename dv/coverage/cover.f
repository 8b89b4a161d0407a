+incdir+dv/coverage
dv/coverage/mfb_plan_cover.sv
dv/coverage/mfb_bind_plan_cover.sv
dv/coverage/mfb_vrb_plan_cover.sv
dv/coverage/mfb_vrb_bind_plan_cover.sv
dv/coverage/mfb_coin_plan_cover.sv
dv/coverage/mfb_bind_coin_plan_cover.sv
dv/coverage/mfb_fdmt_plan_cover.sv
dv/coverage/mfb_fdmt_bind_plan_cover.sv

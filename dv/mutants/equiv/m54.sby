[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_verilog -sv -formal -Iinclude gold.v
read_verilog -sv -formal -Iinclude mutant.v
read_verilog -sv -formal m54.sv
prep -top mfb_fdmt_tree_init_miter
flatten
# Shell outputs of both copies from one set of free inputs
delete t:$anyseq
connect -nounset -set gold.u_history.ram_rdata free_history
connect -nounset -set gate.u_history.ram_rdata free_history
connect -nounset -set gold.u_plan.plan_valid free_plan_valid
connect -nounset -set gate.u_plan.plan_valid free_plan_valid
connect -nounset -set gold.u_plan.plan_valid_next free_plan_valid_next
connect -nounset -set gate.u_plan.plan_valid_next free_plan_valid_next
connect -nounset -set gold.u_plan.plan_data free_plan_rows
connect -nounset -set gate.u_plan.plan_data free_plan_rows
connect -nounset -set gold.u_plan.plan_first free_plan_first
connect -nounset -set gate.u_plan.plan_first free_plan_first
connect -nounset -set gold.u_plan.plan_last free_plan_last
connect -nounset -set gate.u_plan.plan_last free_plan_last
connect -nounset -set gold.u_out.fifo_valid free_out_valid
connect -nounset -set gate.u_out.fifo_valid free_out_valid
connect -nounset -set gold.u_out.fifo_rdata free_out_rdata
connect -nounset -set gate.u_out.fifo_rdata free_out_rdata
connect -nounset -set gold.u_out.fifo_count free_out_count
connect -nounset -set gate.u_out.fifo_count free_out_count
# Requests of both copies to the shells
connect -nounset -set g_take gold.take
connect -nounset -set m_take gate.take
connect -nounset -set g_history_en gold.u_history.ram_en
connect -nounset -set m_history_en gate.u_history.ram_en
connect -nounset -set g_history_we gold.u_history.ram_we
connect -nounset -set m_history_we gate.u_history.ram_we
connect -nounset -set g_history_addr gold.u_history.ram_addr
connect -nounset -set m_history_addr gate.u_history.ram_addr
connect -nounset -set g_history_wdata gold.u_history.ram_wdata
connect -nounset -set m_history_wdata gate.u_history.ram_wdata
connect -nounset -set g_out_push gold.u_out.fifo_push
connect -nounset -set m_out_push gate.u_out.fifo_push
connect -nounset -set g_out_pop gold.u_out.fifo_pop
connect -nounset -set m_out_pop gate.u_out.fifo_pop
connect -nounset -set g_out_wdata gold.u_out.fifo_wdata
connect -nounset -set m_out_wdata gate.u_out.fifo_wdata
opt_clean
# A connection that missed its wire would leave a free signal behind, so the job stops on any undriven wire
check -assert

[files]
gold.v
mutant.v
m54.sv
include

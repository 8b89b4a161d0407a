# m19 against the peak detector, with every register shared between the two copies

# Both copies behind the selector's rule
read_verilog -sv -formal -Iinclude rtl/mfb_level_bank.v rtl/mfb_peak_div.v rtl/mfb_peak_vertex.v rtl/mfb_peak_tau.v
read_verilog -sv -formal -Iinclude gold.v
read_verilog -sv -formal -Iinclude mutant.v
read_verilog -sv -formal -Iinclude -DSHELL=gold_shell -DUNIT=mfb_peak m19.sv
read_verilog -sv -formal -Iinclude -DSHELL=gate_shell -DUNIT=mfb_peak_mutant m19.sv
hierarchy -check
proc
flatten
delete mfb_* $paramod*
memory_map
opt_clean
async2sync

# The default group delay and the look-back word built from it still differ on a slot that is
# not valid, which is never stored, so those two nets are left out of the matching.
equiv_make -blacklist m19_unmatched.txt gold_shell gate_shell equiv
hierarchy -top equiv
select -assert-min 1000 t:$equiv

# Prove
equiv_struct
equiv_simple -set-assumes
equiv_status -assert

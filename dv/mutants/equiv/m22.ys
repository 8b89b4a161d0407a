# m22 against the normalizer's statistics, with every register shared between the two copies

read_verilog -sv -formal -Iinclude rtl/mfb_oem_sort32.v
read_verilog -sv -formal -Iinclude gold.v
read_verilog -sv -formal -Iinclude mutant.v
hierarchy -check
proc
flatten
delete mfb_oem_sort32 $paramod*
memory_map
opt_clean
async2sync

# Bit-level flops and multiplexers, so that the sorter lanes of the tag bit, which no output
# reads, are removed from both copies
simplemap t:$dff t:$mux
opt_clean

# Match the sorter at its stage registers only, which takes a third off the proof time
rename -hide w:u_sort.* w:*level_q %d w:*valid_pipe %d
equiv_make mfb_norm_stats mfb_norm_stats_mutant equiv
hierarchy -top equiv
select -assert-min 1000 t:$equiv

# Prove
equiv_struct
equiv_simple
equiv_status -assert

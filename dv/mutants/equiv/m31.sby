[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -formal -Iinclude gold.v
read_verilog -sv -formal -Iinclude mutant.v
read_verilog -sv -formal m31.sv
prep -top mfb_dec_miter

[files]
gold.v
mutant.v
m31.sv
include

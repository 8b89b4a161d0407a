[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -G COUNT=4 mfb_bitonic_level.v mfb_bitonic_sort.v mfb_bitonic_sort_formal.sv --top mfb_bitonic_sort_formal
prep -top mfb_bitonic_sort_formal

[files]
rtl/mfb_bitonic_level.v
rtl/mfb_bitonic_sort.v
dv/sva/mfb_sort_props.svh
dv/formal/mfb_bitonic_sort_formal.sv

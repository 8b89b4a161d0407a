[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -G COUNT=16 mfb_bitonic_level.v mfb_bitonic_merge.v mfb_bitonic_merge_formal.sv --top mfb_bitonic_merge_formal
prep -top mfb_bitonic_merge_formal

[files]
rtl/mfb_bitonic_level.v
rtl/mfb_bitonic_merge.v
dv/sva/mfb_sort_props.svh
dv/formal/mfb_bitonic_merge_formal.sv

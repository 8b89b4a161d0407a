[options]
mode prove
depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang mfb_oem_sort32.v mfb_oem_sort32_formal.sv --top mfb_oem_sort32_formal
prep -top mfb_oem_sort32_formal

[files]
rtl/mfb_oem_sort32.v
dv/sva/mfb_sort_props.svh
dv/formal/mfb_oem_sort32_formal.sv

[options]
mode prove

[engines]
smtbmc bitwuzla

[script]
read_slang mfb_peak_div.v mfb_peak_div_formal.sv --top mfb_peak_div_formal
prep -top mfb_peak_div_formal

[files]
rtl/mfb_peak_div.v
dv/formal/mfb_peak_div_formal.sv

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . fakeregfile_32x46.v fakeregfile_64x64.v mfb_ram_1r1w.v mfb_ingest.v mfb_ingest_fifo_formal.sv --top mfb_ingest_fifo_formal
prep -top mfb_ingest_fifo_formal

[files]
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/mfb_ram_1r1w.v
rtl/mfb_ingest.v
rtl/include/mfb_defs.vh
rtl/small/mfb_build.vh
dv/formal/mfb_ingest_fifo_formal.sv

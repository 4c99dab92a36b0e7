[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang mgw_fbuf_addr.v mgw_fbuf_rot.v mgw_fbuf_level8.v mgw_fbuf_skew_fv.sv --top mgw_fbuf_skew_fv
prep -top mgw_fbuf_skew_fv

[files]
../../rtl/mgw_defs.vh
../../rtl/mgw_fbuf_addr.v
../../rtl/mgw_fbuf_rot.v
../../rtl/mgw_fbuf_level8.v
mgw_fbuf_skew_fv.sv

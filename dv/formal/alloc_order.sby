[options]
mode prove

[engines]
abc pdr

[script]
read_slang mgw_alloc.v mgw_alloc_fv.sv --top mgw_alloc_fv
prep -top mgw_alloc_fv

[files]
../../rtl/mgw_defs.vh
../../rtl/mgw_alloc.v
mgw_alloc_fv.sv

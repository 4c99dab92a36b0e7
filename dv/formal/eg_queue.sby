[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang mgw_syndrome.v mgw_eg_check.v mgw_eg_queue.v mgw_egress.v mgw_eg_queue_fv.sv --top mgw_eg_queue_fv
prep -top mgw_eg_queue_fv
# Cut the row check: its flags reach only the uncorrectable bit, and its syndromes would
# bring both stripe buffers into the model.
cutpoint mgw_egress/u_check

[files]
../../rtl/mgw_defs.vh
../../rtl/mgw_syndrome.v
../../rtl/mgw_eg_check.v
../../rtl/mgw_eg_queue.v
../../rtl/mgw_egress.v
mgw_eg_queue_fv.sv

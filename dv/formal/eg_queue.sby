[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang mgw_fbuf_rot.v mgw_syndrome.v mgw_eg_check.v mgw_eg_queue.v mgw_eg_stair_idle.sv mgw_egress.v mgw_eg_queue_fv.sv --top mgw_eg_queue_fv
prep -top mgw_eg_queue_fv
# Cut the stripe data: the row flags reach only the uncorrectable bit, and the rows only the
# output data, while their registers would bring 12,288 bits into the model.
cutpoint w:u_egress.cross_reg w:u_egress.even_buffer_reg w:u_egress.odd_buffer_reg w:u_egress.stripe_flags

[files]
../../rtl/mgw_defs.vh
../../rtl/mgw_fbuf_rot.v
../../rtl/mgw_syndrome.v
../../rtl/mgw_eg_check.v
../../rtl/mgw_eg_queue.v
../../rtl/mgw_egress.v
mgw_eg_stair_idle.sv
mgw_eg_queue_fv.sv

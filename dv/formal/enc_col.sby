[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang mgw_enc_col.v mgw_enc_col_fv.sv --top mgw_enc_col_fv
prep -top mgw_enc_col_fv
# Flatten so that the columns other than column 0 drop out of the model
flatten
opt_clean

[files]
../../rtl/mgw_defs.vh
../../rtl/mgw_enc_col.v
mgw_enc_col_fv.sv

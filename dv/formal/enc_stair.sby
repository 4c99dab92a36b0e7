[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang mgw_ram_sp.v mgw_enc_row.v mgw_enc_store.v mgw_enc_stair.v mgw_enc_stair_fv.sv --top mgw_enc_stair_fv
prep -top mgw_enc_stair_fv
# Flatten so that the data path, which no assertion reads, drops out of the model
flatten
opt_clean

[files]
../../rtl/mgw_defs.vh
../../rtl/mgw_ram_sp.v
../../rtl/mgw_enc_row.v
../../rtl/mgw_enc_store.v
../../rtl/mgw_enc_stair.v
mgw_enc_stair_fv.sv

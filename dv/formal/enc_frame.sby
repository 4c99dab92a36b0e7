[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang mgw_enc_row.v mgw_enc_col.v mgw_enc_prod.v mgw_enc_track.sv mgw_enc_frame_fv.sv --top mgw_enc_frame_fv
prep -top mgw_enc_frame_fv
# Split the row registers, so that only the tagged bits of the information rows stay in the
# model. The column state stays in, because the reader has already flattened the hierarchy.
flatten
splitcells
splitnets -driver
opt_clean

[files]
../../rtl/mgw_defs.vh
../../rtl/mgw_enc_row.v
../../rtl/mgw_enc_col.v
../../rtl/mgw_enc_prod.v
../checkers/mgw_enc_track.sv
mgw_enc_frame_fv.sv

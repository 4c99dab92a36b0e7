+incdir+rtl
rtl/mgw_enc_row.v
rtl/mgw_enc_col.v
rtl/mgw_enc.v
dv/checkers/mgw_enc_track.sv
dv/checkers/mgw_enc_chk.sv
dv/checkers/mgw_enc_frame_chk.sv
dv/unit/enc/tb_enc.sv

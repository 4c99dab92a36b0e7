+incdir+rtl
+define+MGW_SYNTH_MACROS
dv/models/fakeram7_64x256.v
rtl/mgw_ram_sp.v
rtl/mgw_enc_row.v
rtl/mgw_enc_col.v
rtl/mgw_enc_prod.v
rtl/mgw_enc_store.v
rtl/mgw_enc_stair.v
rtl/mgw_enc.v
dv/checkers/mgw_enc_track.sv
dv/checkers/mgw_enc_chk.sv
dv/checkers/mgw_enc_frame_chk.sv
dv/unit/enc/tb_enc.sv

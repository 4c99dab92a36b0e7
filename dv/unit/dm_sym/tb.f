+incdir+rtl
rtl/mgw_dm_minima.v
rtl/mgw_dm_argmin.v
rtl/mgw_dm_sym.v
dv/checkers/mgw_dm_sym_chk.sv
dv/unit/dm_sym/tb_dm_sym.sv

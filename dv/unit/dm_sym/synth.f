+incdir+rtl
rtl/mgw_dm_minima.v
rtl/mgw_dm_argmin.v
rtl/mgw_dm_sym.v

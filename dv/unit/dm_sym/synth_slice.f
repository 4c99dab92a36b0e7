+incdir+rtl
rtl/mgw_clock_gate.v
rtl/mgw_dm_minima.v
rtl/mgw_dm_argmin.v
rtl/mgw_dm_sym.v
rtl/mgw_dm_table.v
rtl/mgw_dm_slice.v

+incdir+rtl
dv/gate/dm_group_tb.sv

+incdir+rtl
dv/gate/dm_reset_tb.sv

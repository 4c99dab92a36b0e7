+incdir+rtl
dv/gate/reset_tb.sv

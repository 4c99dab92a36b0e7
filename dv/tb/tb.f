+incdir+rtl
+incdir+dv/tb
-f rtl/soft.f
dv/tb/mgw_tb_if.sv
dv/tb/mgw_tb_pkg.sv
dv/tb/tb.sv

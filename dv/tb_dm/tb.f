+incdir+rtl
+incdir+dv/tb
+incdir+dv/tb_dm
-f rtl/soft.f
dv/checkers/mgw_dm_regs_chk.sv
dv/checkers/mgw_dm_in_chk.sv
dv/checkers/mgw_dm_out_chk.sv
dv/checkers/mgw_port_chk.sv
dv/tb_dm/mgw_dm_tb_if.sv
dv/tb_dm/mgw_dm_tb_pkg.sv
dv/tb_dm/mgw_dm_tb_counters.sv
dv/tb_dm/tb_dm.sv

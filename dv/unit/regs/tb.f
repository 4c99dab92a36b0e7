+incdir+rtl
rtl/mgw_keep_ones.v
rtl/mgw_regs.v
rtl/mgw_mon.v
rtl/mgw_sat_counters.v
dv/checkers/mgw_regs_chk.sv
dv/checkers/mgw_mon_chk.sv
dv/unit/regs/tb_regs.sv

+incdir+rtl
rtl/mgw_regs.v
rtl/mgw_mon.v
dv/checkers/mgw_regs_chk.sv
dv/checkers/mgw_mon_chk.sv
dv/unit/regs/tb_regs.sv

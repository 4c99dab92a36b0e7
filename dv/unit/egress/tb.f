+incdir+rtl
rtl/mgw_fbuf_rot.v
rtl/mgw_syndrome.v
rtl/mgw_eg_check.v
rtl/mgw_eg_queue.v
rtl/mgw_eg_stair.v
rtl/mgw_eg_stair_check.v
rtl/mgw_ram_sp.v
rtl/mgw_egress.v
dv/checkers/mgw_egress_chk.sv
dv/checkers/mgw_eg_queue_chk.sv
dv/unit/egress/tb_egress.sv
dv/unit/egress/tb_egress_stair.sv

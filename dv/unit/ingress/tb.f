+incdir+rtl
rtl/mgw_fbuf_rot.v
rtl/mgw_fbuf_level8.v
rtl/mgw_in_scale.v
rtl/mgw_ingress.v
dv/checkers/mgw_ingress_chk.sv
dv/unit/ingress/tb_ingress.sv

+incdir+rtl
rtl/mgw_ram_sp.v
rtl/mgw_alloc.v
rtl/mgw_fbuf_addr.v
rtl/mgw_fbuf_rot.v
rtl/mgw_fbuf_col.v
rtl/mgw_fbuf_level8.v
rtl/mgw_fbuf_lane.v
rtl/mgw_fbuf.v
dv/checkers/mgw_fbuf_chk.sv
dv/unit/fbuf/tb_fbuf_rot.sv
dv/unit/fbuf/tb_fbuf_env.sv
dv/unit/fbuf/tb_fbuf.sv

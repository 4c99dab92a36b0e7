+incdir+rtl
rtl/mgw_ram_sp.v
rtl/mgw_alloc.v
rtl/mgw_fbuf_addr.v
rtl/mgw_fbuf_rot.v
rtl/mgw_fbuf_xpose.v
rtl/mgw_fbuf_bank.v
rtl/mgw_fbuf_wr.v
rtl/mgw_fbuf_rd_slice.v
rtl/mgw_fbuf_rd.v
rtl/mgw_fbuf.v
dv/checkers/mgw_fbuf_chk.sv
dv/unit/fbuf/tb_fbuf.sv

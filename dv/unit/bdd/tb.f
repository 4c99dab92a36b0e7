+incdir+rtl
rtl/mgw_syndrome.v
rtl/mgw_bdd_pos_rom.v
rtl/mgw_bdd_s1_rom.v
rtl/mgw_bdd_root_rom.v
rtl/mgw_bdd_locate.v
rtl/mgw_bdd.v
dv/checkers/mgw_bdd_chk.sv
dv/unit/bdd/tb_bdd.sv

+incdir+rtl
rtl/mgw_clock_gate.v
rtl/mgw_min_tree.v
rtl/mgw_popcount.v
rtl/mgw_lr_search.v
rtl/mgw_sabm.v
rtl/mgw_syndrome.v
rtl/mgw_bdd_s1_rom.v
rtl/mgw_bdd_root_rom.v
rtl/mgw_bdd_pos_rom.v
rtl/mgw_bdd_locate.v
rtl/mgw_bdd.v
rtl/mgw_lane.v
dv/checkers/mgw_lane_chk.sv
dv/checkers/mgw_clock_gate_chk.sv
dv/unit/lane/tb_lane.sv

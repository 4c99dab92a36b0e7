+incdir+rtl
+incdir+dv/tb
-f rtl/soft.f
dv/checkers/mgw_ingress_chk.sv
dv/checkers/mgw_fbuf_chk.sv
dv/checkers/mgw_sched_track.sv
dv/checkers/mgw_sched_chk.sv
dv/checkers/mgw_lane_chk.sv
dv/checkers/mgw_bdd_chk.sv
dv/checkers/mgw_clock_gate_chk.sv
dv/checkers/mgw_egress_chk.sv
dv/checkers/mgw_regs_chk.sv
dv/checkers/mgw_mon_chk.sv
dv/checkers/mgw_eg_queue_chk.sv
dv/checkers/mgw_sched_chan_chk.sv
dv/checkers/mgw_set_use_chk.sv
dv/checkers/mgw_enc_track.sv
dv/checkers/mgw_enc_chk.sv
dv/checkers/mgw_enc_frame_chk.sv
dv/checkers/mgw_port_chk.sv
dv/checkers/mgw_sc_port_chk.sv
dv/tb/mgw_tb_if.sv
dv/tb/mgw_tb_pkg.sv
dv/tb/tb.sv

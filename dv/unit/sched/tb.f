+incdir+rtl
rtl/mgw_popcount.v
rtl/mgw_sched_chan.v
rtl/mgw_sched_stair.v
rtl/mgw_sched.v
dv/checkers/mgw_sched_track.sv
dv/checkers/mgw_sched_chk.sv
dv/checkers/mgw_sched_chan_chk.sv
dv/unit/sched/tb_sched_env.sv
dv/unit/sched/tb_sched_stair_env.sv
dv/unit/sched/tb_sched.sv

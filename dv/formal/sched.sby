[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang mgw_popcount.v mgw_sched_chan.v mgw_sched_stair.v mgw_sched.v mgw_alloc.v mgw_sched_track.sv mgw_sched_fv.sv --top mgw_sched_fv
prep -top mgw_sched_fv

[files]
../../rtl/mgw_defs.vh
../../rtl/mgw_popcount.v
../../rtl/mgw_sched_chan.v
../../rtl/mgw_sched_stair.v
../../rtl/mgw_sched.v
../../rtl/mgw_alloc.v
../checkers/mgw_sched_track.sv
mgw_sched_fv.sv

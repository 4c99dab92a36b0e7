[options]
mode prove

[engines]
abc pdr

[script]
read_slang mgw_dm_in_gear.v mgw_dm_out_gear.v mgw_dm_gearbox_fv.sv --top mgw_dm_gearbox_fv
prep -top mgw_dm_gearbox_fv

[files]
../../rtl/mgw_dm_in_gear.v
../../rtl/mgw_dm_out_gear.v
mgw_dm_gearbox_fv.sv

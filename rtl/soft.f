+incdir+rtl
rtl/mgw_alloc.v
rtl/mgw_bdd.v
rtl/mgw_bdd_locate.v
rtl/mgw_bdd_pos_rom.v
rtl/mgw_bdd_root_rom.v
rtl/mgw_bdd_s1_rom.v
rtl/mgw_clock_gate.v
rtl/mgw_eg_check.v
rtl/mgw_enc.v
rtl/mgw_enc_col.v
rtl/mgw_enc_row.v
rtl/mgw_enc_prod.v
rtl/mgw_enc_stair.v
rtl/mgw_enc_store.v
rtl/mgw_eg_queue.v
rtl/mgw_eg_stair.v
rtl/mgw_eg_stair_check.v
rtl/mgw_egress.v
rtl/mgw_engine.v
rtl/mgw_fbuf.v
rtl/mgw_fbuf_addr.v
rtl/mgw_fbuf_col.v
rtl/mgw_fbuf_lane.v
rtl/mgw_fbuf_level8.v
rtl/mgw_fbuf_rot.v
rtl/mgw_in_scale.v
rtl/mgw_ingress.v
rtl/mgw_lane.v
rtl/mgw_lr_search.v
rtl/mgw_min_tree.v
rtl/mgw_keep_ones.v
rtl/mgw_mon.v
rtl/mgw_popcount.v
rtl/mgw_ram_sp.v
rtl/mgw_regs.v
rtl/mgw_sat_counters.v
rtl/mgw_sabm.v
rtl/mgw_sched.v
rtl/mgw_sched_chan.v
rtl/mgw_sched_stair.v
rtl/mgw_syndrome.v
rtl/mgw_top.v
rtl/mgw_dm_argmin.v
rtl/mgw_dm_minima.v
rtl/mgw_dm_sym.v
rtl/mgw_dm_table.v
rtl/mgw_dm_slice.v
rtl/mgw_dm_energy.v
rtl/mgw_dm_regs.v
rtl/mgw_dm_in_gear.v
rtl/mgw_dm_in.v
rtl/mgw_dm_out_gear.v
rtl/mgw_dm_out.v
rtl/mgw_demap.v
rtl/mgw_rx.v

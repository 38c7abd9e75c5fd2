+incdir+rtl
rtl/hic_secded_check.v
rtl/hic_secded_enc.v
rtl/hic_secded_dec.v
rtl/hic_entry_enc.v
rtl/hic_entry_dec.v
rtl/hic_fifo.v
rtl/hic_fifo_ram.v
rtl/hic_prefix_or.v
rtl/hic_prio_enc.v
rtl/hic_rr_arb.v
rtl/hic_ram_sp.v
rtl/hic_ram_1r1w.v
rtl/hic_cfg_pol.v
rtl/hic_cfg.v
rtl/hic_port_dec.v
rtl/hic_port_cpl.v
rtl/hic_port_rec.v
rtl/hic_port_rbuf.v
rtl/hic_port_err.v
rtl/hic_port_haz.v
rtl/hic_port_idq.v
rtl/hic_port_rd.v
rtl/hic_port_wr.v
rtl/hic_port.v
rtl/hic_mcache_bank.v
rtl/hic_mcache_mshr.v
rtl/hic_mcache_park.v
rtl/hic_mcache_wbuf.v
rtl/hic_mcache_wq.v
rtl/hic_mcache_cmd.v
rtl/hic_mcache.v
rtl/hic_lock_table.v
rtl/hic_lock_hold.v
rtl/hic_lock_grace.v
rtl/hic_lock_merge.v
rtl/hic_lock_lane.v
rtl/hic_lock.v
rtl/hic_decomp_parse.v
rtl/hic_decomp_exec.v
rtl/hic_decomp.v
rtl/hic_arb_credit.v
rtl/hic_arb_port.v
rtl/hic_arb.v
rtl/hic_mig_share.v
rtl/hic_mig_ctx.v
rtl/hic_mig_copy_task.v
rtl/hic_mig_copy_line.v
rtl/hic_mig_copy_write.v
rtl/hic_mig_copy.v
rtl/hic_mig_dj.v
rtl/hic_mig_cmd_walk.v
rtl/hic_mig_cmd.v
rtl/hic_mig.v
rtl/hic_comp_hash.v
rtl/hic_comp_hist.v
rtl/hic_comp_scan.v
rtl/hic_comp_parse.v
rtl/hic_comp_code.v
rtl/hic_comp_emit.v
rtl/hic_comp_engine.v
rtl/hic_comp.v
rtl/hic_alloc_engine.v
rtl/hic_alloc.v
rtl/hic_meta_mux.v
rtl/hic_heat_queue.v
rtl/hic_heat.v
rtl/hic_heat_decay.v
rtl/hic_reset.v
rtl/hic_core.v
rtl/hic_top_n.v

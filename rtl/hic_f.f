+incdir+rtl
rtl/hic_secded_enc.v
rtl/hic_secded_dec.v
rtl/hic_entry_enc.v
rtl/hic_entry_dec.v
rtl/hic_fifo.v
rtl/hic_prefix_or.v
rtl/hic_rr_arb.v
rtl/hic_ram_sp.v
rtl/hic_ram_1r1w.v
rtl/hic_cfg.v
rtl/hic_port_dec.v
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
rtl/hic_mcache.v
rtl/hic_lock.v
rtl/hic_arb_credit.v
rtl/hic_arb_port.v
rtl/hic_arb.v
rtl/hic_core.v
rtl/hic_top_f.v

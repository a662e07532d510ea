mst_ram_sp.v
mst_ram_1r1w.v
mst_ram_queued.v
mst_ram_banked.v
mst_onehot_enc.v
mst_prio_enc.v
mst_rr_arb.v
mst_fifo.v
mst_rate_limit.v
mst_reset_copies.v

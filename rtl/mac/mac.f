mst_crc32_d64.v
mst_mac_tx.v
mst_mac_rx.v

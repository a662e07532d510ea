mst_tuple_cam.v
mst_rx_tcp_opts.v
mst_rx_verdict.v
mst_rx_eth.v
mst_rx_ip.v
mst_rx_payload.v
mst_rx_parser.v
mst_rx_fifo.v
mst_rx_regs.v
mst_rst_reply.v

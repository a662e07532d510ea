mst_axi_iso_chk.sv
mst_axil_regs_chk.sv
mst_dma_c2h_chk.sv
mst_fifo_chk.sv
mst_iss_hash_chk.sv
mst_frame_builder_chk.sv
mst_instr_chk.sv
mst_instr_trace_chk.sv
mst_mac_rx_chk.sv
mst_mac_tx_chk.sv
mst_order_ctrl_chk.sv
mst_order_throttle_chk.sv
mst_patcher_chk.sv
mst_ram_banked_chk.sv
mst_ram_queued_chk.sv
mst_rate_limit_chk.sv
mst_rst_reply_chk.sv
mst_rtx_buf_chk.sv
mst_rx_fifo_chk.sv
mst_rx_parser_chk.sv
mst_rx_verdict_chk.sv
mst_seq_acct_chk.sv
mst_session_table_chk.sv
mst_tcp_engine_chk.sv
mst_timers_chk.sv
mst_tmpl_store_chk.sv
mst_tuple_cam_chk.sv
mst_tx_sched_chk.sv

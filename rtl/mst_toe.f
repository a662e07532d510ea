+incdir+include
+incdir+checksum
common/mst_ram_sp.v
common/mst_ram_1r1w.v
common/mst_ram_queued.v
common/mst_ram_banked.v
common/mst_onehot_enc.v
common/mst_prio_enc.v
common/mst_rr_arb.v
common/mst_fifo.v
common/mst_rate_limit.v
common/mst_reset_copies.v
checksum/mst_csum_add16.v
checksum/mst_csum_csa.v
checksum/mst_csum_acc64.v
mac/mst_crc32_d64.v
mac/mst_mac_tx.v
mac/mst_mac_rx.v
rx/mst_tuple_cam.v
rx/mst_rx_tcp_opts.v
rx/mst_rx_verdict.v
rx/mst_rx_eth.v
rx/mst_rx_ip.v
rx/mst_rx_payload.v
rx/mst_rx_parser.v
rx/mst_rx_fifo.v
rx/mst_rx_regs.v
rx/mst_rst_reply.v
tcp/mst_rtt_est.v
tcp/mst_iss_hash.v
tcp/mst_timers.v
tcp/mst_tcp_compare.v
tcp/mst_tcp_update.v
tcp/mst_tcp_intake.v
tcp/mst_tcp_mirror.v
tcp/mst_tcp_rtt.v
tcp/mst_tcp_results.v
tcp/mst_tcp_engine.v
session/mst_session_table.v
template/mst_tmpl_rules.v
template/mst_tmpl_desc.v
template/mst_tmpl_rows.v
template/mst_tmpl_meta.v
template/mst_tmpl_store.v
order/mst_order_mpq.v
order/mst_order_spec.v
order/mst_order_arm.v
order/mst_order_pick.v
order/mst_order_slots.v
order/mst_order_status_queue.v
order/mst_order_report.v
order/mst_order_throttle.v
order/mst_order_ctrl.v
patcher/mst_dec_fmt.v
patcher/mst_patcher.v
rtx/mst_sched_rr_pick.v
rtx/mst_tx_sched.v
rtx/mst_hdr_image.v
rtx/mst_frame_prep.v
rtx/mst_frame_start.v
rtx/mst_frame_header.v
rtx/mst_frame_events.v
rtx/mst_frame_builder.v
rtx/mst_seq_acct.v
rtx/mst_rtx_free.v
rtx/mst_rtx_copy.v
rtx/mst_rtx_dma_in.v
rtx/mst_rtx_banks.v
rtx/mst_rtx_events.v
rtx/mst_rtx_lists.v
rtx/mst_rtx_lookup.v
rtx/mst_rtx_buf.v
host/mst_axil_regs.v
host/mst_axi_iso.v
host/mst_send_mss.v
host/mst_host_count.v
host/mst_dma_h2c.v
host/mst_dma_c2h.v
host/mst_dma.v
instr/mst_instr_count_ram.v
instr/mst_instr_counters.v
instr/mst_instr_trace.v
instr/mst_instr.v
mst_toe.v

mst_order_mpq.v
mst_order_spec.v
mst_order_arm.v
mst_order_pick.v
mst_order_slots.v
mst_order_status_queue.v
mst_order_report.v
mst_order_throttle.v
mst_order_ctrl.v

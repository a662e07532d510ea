[tasks]
prove
bmc
spec_protocol spec
cover

[options]
timeout 1800
prove: mode prove
bmc: mode bmc
bmc: depth 13
spec: mode prove
spec: depth 6
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
bmc: abc bmc3
spec: smtbmc yices
cover: smtbmc yices

[script]
spec_protocol: read_slang --std 1800-2017 -I . mst_order_mpq.v mst_order_spec.v mst_order_arm.v mst_order_pick.v mst_order_slots.v mst_order_status_queue.v mst_order_report.v mst_order_throttle_free.v mst_order_ctrl.v mst_order_ctrl_formal.sv --top mst_order_ctrl_formal -G SPEC_CHECKS=2 -G TRACK_CHECKS=0 -G COUNT_CHECKS=0 -G BASE_CHECKS=0
bmc: read_slang --std 1800-2017 -I . mst_order_mpq.v mst_order_spec.v mst_order_arm.v mst_order_pick.v mst_order_slots.v mst_order_status_queue.v mst_order_report.v mst_order_throttle_free.v mst_order_ctrl.v mst_order_ctrl_formal.sv --top mst_order_ctrl_formal
prove: read_slang --std 1800-2017 -I . mst_order_mpq.v mst_order_spec.v mst_order_arm.v mst_order_pick.v mst_order_slots.v mst_order_status_queue.v mst_order_report.v mst_order_throttle_free.v mst_order_ctrl.v mst_order_ctrl_formal.sv --top mst_order_ctrl_formal -G TRACK_CHECKS=0 -G COUNT_CHECKS=0
cover: read_slang --std 1800-2017 -I . mst_order_mpq.v mst_order_spec.v mst_order_arm.v mst_order_pick.v mst_order_slots.v mst_order_status_queue.v mst_order_report.v mst_order_throttle_free.v mst_order_ctrl.v mst_order_ctrl_formal.sv --top mst_order_ctrl_formal
prep -top mst_order_ctrl_formal

[files]
../../../rtl/include/mst_defs.vh
../../../rtl/order/mst_order_mpq.v
../../../rtl/order/mst_order_spec.v
../../../rtl/order/mst_order_arm.v
../../../rtl/order/mst_order_pick.v
../../../rtl/order/mst_order_slots.v
../../../rtl/order/mst_order_status_queue.v
../../../rtl/order/mst_order_report.v
mst_order_throttle_free.v
../../../rtl/order/mst_order_ctrl.v
mst_order_ctrl_formal.sv

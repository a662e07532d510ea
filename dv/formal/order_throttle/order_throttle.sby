[tasks]
prove
cover

[options]
timeout 1800
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --std 1800-2017 -I . mst_order_throttle.v mst_order_throttle_formal.sv --top mst_order_throttle_formal
cover: read_slang --std 1800-2017 -I . mst_order_throttle.v mst_order_throttle_formal.sv --top mst_order_throttle_formal -G BURST_MAX=3 -G PERIOD_MAX=3 -G TICK_MAX=4
prep -top mst_order_throttle_formal

[files]
../../../rtl/include/mst_defs.vh
../../../rtl/order/mst_order_throttle.v
mst_order_throttle_formal.sv

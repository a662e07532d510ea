+incdir+../../../rtl/include
../../../rtl/order/mst_order_throttle.v
tb_mst_order_throttle.sv

+incdir+../../../rtl/include
../../../rtl/order/mst_order_throttle.v
../../checkers/mst_order_throttle_chk.sv
tb_mst_order_throttle.sv

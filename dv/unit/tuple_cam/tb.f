+incdir+../../../rtl/include
../../../rtl/common/mst_onehot_enc.v
../../../rtl/rx/mst_tuple_cam.v
../../checkers/mst_tuple_cam_chk.sv
tb_mst_tuple_cam.sv

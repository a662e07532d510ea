+incdir+../../rtl/include
../model/mst_types_pkg.sv
../model/mst_model_pkg.sv
../model/mst_throttle_pkg.sv
model_selftest.sv

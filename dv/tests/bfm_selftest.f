+incdir+../../rtl/include
../model/mst_types_pkg.sv
../model/mst_model_pkg.sv
../model/mst_throttle_pkg.sv
../bfm/mst_bfm_pkg.sv
../bfm/mst_strat_pkg.sv
../bfm/mst_pcs_bfm.sv
../bfm/mst_axi_mem_bfm.sv
../bfm/mst_axil_master_bfm.sv
../bfm/mst_strat_bfm.sv
../tb/mst_tb_pkg.sv
bfm_selftest.sv

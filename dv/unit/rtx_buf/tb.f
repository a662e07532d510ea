+incdir+../../../rtl/include
../../../rtl/common/macro_models/fakeram7_256x256.v
../../../rtl/common/macro_models/fakeram7_256x32.v
../../../rtl/common/macro_models/fakeram7_2048x39.v
../../../rtl/common/macro_models/fakeram_256x128.v
../../../rtl/common/macro_models/fakeram_256x64.v
../../../rtl/common/macro_models/fakeregfile_128x64.v
../../../rtl/common/macro_models/fakeregfile_64x64.v
../../../rtl/common/mst_ram_sp.v
../../../rtl/common/mst_ram_1r1w.v
../../../rtl/common/mst_ram_queued.v
../../../rtl/rtx/mst_rtx_free.v
../../../rtl/rtx/mst_rtx_copy.v
../../../rtl/rtx/mst_rtx_dma_in.v
../../../rtl/rtx/mst_rtx_banks.v
../../../rtl/rtx/mst_rtx_events.v
../../../rtl/rtx/mst_rtx_lists.v
../../../rtl/rtx/mst_rtx_lookup.v
../../../rtl/rtx/mst_rtx_buf.v
../../checkers/mst_rtx_buf_chk.sv
../../checkers/mst_ram_queued_chk.sv
tb_mst_rtx_buf.sv

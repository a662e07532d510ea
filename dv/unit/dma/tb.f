+incdir+../../../rtl/include
../../../rtl/common/mst_fifo.v
../../../rtl/common/mst_ram_sp.v
../../../rtl/common/mst_ram_1r1w.v
../../../rtl/host/mst_axi_iso.v
../../../rtl/host/mst_dma_h2c.v
../../../rtl/host/mst_dma_c2h.v
../../../rtl/host/mst_dma.v
../../../rtl/host/mst_host_count.v
tb_mst_dma.sv
../../checkers/mst_axi_iso_chk.sv
../../checkers/mst_dma_c2h_chk.sv

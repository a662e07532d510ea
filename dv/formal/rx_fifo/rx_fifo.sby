[tasks]
rows
bmc full
cover full
prove small
small_cover small

[options]
timeout 1800
rows: mode prove
rows: depth 6
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 24
prove: mode prove
prove: depth 3
small_cover: mode cover
small_cover: depth 40

[engines]
rows: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices
prove: smtbmc yices
small_cover: smtbmc yices

[script]
rows: read_slang --std 1800-2017 mst_fifo.v ram_model.sv mst_rx_fifo.v mst_rx_fifo_formal.sv --top mst_rx_fifo_formal -G BEAT_CHECKS=0
full: read_slang --std 1800-2017 mst_fifo.v ram_model.sv mst_rx_fifo.v mst_rx_fifo_formal.sv --top mst_rx_fifo_formal
small: read_slang --std 1800-2017 mst_fifo.v ram_model.sv mst_rx_fifo.v mst_rx_fifo_formal.sv --top mst_rx_fifo_formal -G ROWS=8 -G SLOTS=2 -G SEGMENT_MAX=63 -G SEGMENT_LIMIT=63 -G ENTRIES=2 -G SEQ_W=2 -G HELPERS=1
prep -top mst_rx_fifo_formal
# The pipeline helpers read records at positions that depend on other records, which is a loop
# through one memory cell unless the memories are flops.
small: memory_map
small: opt -fast
# Out-of-range bits of the beat shifter are x after techmap, which the AIG writer refuses.
bmc: memory_map
bmc: techmap
bmc: opt -fast
bmc: setundef -undriven -anyseq
bmc: setundef -anyseq

[files]
../../../rtl/common/mst_fifo.v
../../../rtl/rx/mst_rx_fifo.v
ram_model.sv
mst_rx_fifo_formal.sv

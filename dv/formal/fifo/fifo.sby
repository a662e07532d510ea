[tasks]
flop3 prove
flop4 prove
ram4 prove
flop4_cover cover flop4
ram4_cover cover ram4

[options]
timeout 1800
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
flop3: read_slang --std 1800-2017 mst_fifo.v mst_fifo_formal.sv --top mst_fifo_formal -G WIDTH=2 -G DEPTH=3
flop4: read_slang --std 1800-2017 mst_fifo.v mst_fifo_formal.sv --top mst_fifo_formal -G WIDTH=2 -G DEPTH=4
ram4: read_slang --std 1800-2017 mst_fifo.v ram_model.sv mst_fifo_formal.sv --top mst_fifo_formal -G WIDTH=1025 -G DEPTH=4 -G KEEP_W=2 -G FILL_LIMIT=3
prep -top mst_fifo_formal

[files]
../../../rtl/common/mst_fifo.v
mst_fifo_formal.sv
ram_model.sv

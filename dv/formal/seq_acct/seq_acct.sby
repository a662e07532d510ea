[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -I. -D MST_FORMAL mst_seq_acct.v mst_seq_acct_chk.sv mst_seq_acct_formal.sv --top mst_seq_acct_formal
prep -top mst_seq_acct_formal

[files]
../../../rtl/include/mst_defs.vh
../../../rtl/rtx/mst_seq_acct.v
../../../dv/checkers/mst_seq_acct_chk.sv
mst_seq_acct_formal.sv

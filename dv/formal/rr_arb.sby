[tasks]
n5
n8

[options]
mode prove

[engines]
abc pdr

[script]
n5: read_slang -DSYNTHESIS -DFORMAL kh_rr_arb.sv fv_rr_arb.sv --top fv_rr_arb -G N=5
n8: read_slang -DSYNTHESIS -DFORMAL kh_rr_arb.sv fv_rr_arb.sv --top fv_rr_arb -G N=8
prep -top fv_rr_arb

[files]
../../rtl/common/kh_rr_arb.sv
fv_rr_arb.sv

[tasks]
prove

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL kh_pkg.sv fv_pkg.sv kh_rr_arb.sv kh_rf_1r1w.sv kh_buf_alloc.sv fv_buf_alloc.sv --top fv_buf_alloc
prep -top fv_buf_alloc

[files]
../../rtl/kh_pkg.sv
fv_pkg.sv
../../rtl/common/kh_rr_arb.sv
../../rtl/common/kh_rf_1r1w.sv
../../rtl/buf/kh_buf_alloc.sv
fv_buf_alloc.sv

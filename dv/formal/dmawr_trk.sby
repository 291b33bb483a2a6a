[tasks]
prove

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL kh_pkg.sv kh_rr_arb.sv kh_dmawr_trk.sv fv_dmawr_trk.sv --top fv_dmawr_trk
prep -top fv_dmawr_trk

[files]
../../rtl/kh_pkg.sv
../../rtl/common/kh_rr_arb.sv
../../rtl/dmawr/kh_dmawr_trk.sv
fv_dmawr_trk.sv

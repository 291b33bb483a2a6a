[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL kh_pkg.sv fv_pkg.sv kh_rr_arb.sv kh_cmdctx_tags.sv fv_cmdctx_tags.sv --top fv_cmdctx_tags
prep -top fv_cmdctx_tags

[files]
../../rtl/kh_pkg.sv
fv_pkg.sv
../../rtl/common/kh_rr_arb.sv
../../rtl/cmdctx/kh_cmdctx_tags.sv
fv_cmdctx_tags.sv

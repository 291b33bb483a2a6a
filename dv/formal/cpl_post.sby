[tasks]
prove

[options]
mode bmc
depth 26

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DFORMAL kh_pkg.sv fv_pkg.sv kh_fifo_ctrl.sv kh_fifo.sv kh_rf_1r1w.sv kh_cpl_post.sv fv_cpl_post.sv --top fv_cpl_post
prep -top fv_cpl_post

[files]
../../rtl/kh_pkg.sv
fv_pkg.sv
../../rtl/common/kh_fifo_ctrl.sv
../../rtl/common/kh_fifo.sv
../../rtl/common/kh_rf_1r1w.sv
../../rtl/cpl/kh_cpl_post.sv
fv_cpl_post.sv

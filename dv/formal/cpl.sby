[tasks]
prove

[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DFORMAL kh_pkg.sv fv_pkg.sv kh_rr_arb.sv kh_fifo_ctrl.sv kh_fifo.sv kh_sram_sp.sv kh_rf_1r1w.sv fv_fakeregfile_32x46.sv kh_fw_window.sv kh_cpl_post.sv kh_cpl.sv fv_cpl.sv --top fv_cpl
prep -top fv_cpl

[files]
../../rtl/kh_pkg.sv
fv_pkg.sv
../../rtl/common/kh_rr_arb.sv
../../rtl/common/kh_fifo_ctrl.sv
../../rtl/common/kh_fifo.sv
../../rtl/common/kh_rf_1r1w.sv
../../rtl/common/kh_sram_sp.sv
../../rtl/common/kh_fw_window.sv
../../rtl/cpl/kh_cpl_post.sv
../../rtl/cpl/kh_cpl.sv
fv_fakeregfile_32x46.sv
fv_cpl.sv

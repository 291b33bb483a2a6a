// Common library
kh_fifo_ctrl.sv
kh_fifo.sv
kh_fw_window.sv
kh_skid.sv
kh_rr_arb.sv
kh_wrr_credit.sv
kh_sram_sp.sv
kh_rf_1r1w.sv
kh_clk_gate.sv
kh_rst_sync.sv
kh_axi_rd_mux.sv
kh_axi_wr_mux.sv

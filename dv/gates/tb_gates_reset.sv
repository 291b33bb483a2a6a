// Netlist reset from unknown state

`timescale 1ns / 1ps

module tb_gates_reset;

  localparam int unsigned HalfPeriod = 1;
  localparam int unsigned CyclesBefore = 8;
  localparam int unsigned CyclesInReset = 16;
  localparam int unsigned CyclesAfter = 2000;
  localparam int unsigned SettleCycles = 8;

  logic clk;
  logic rst_n;

  // Outputs
  wire s_bar_awready;
  wire s_bar_wready;
  wire [7:0] s_bar_bid;
  wire [1:0] s_bar_bresp;
  wire s_bar_bvalid;
  wire s_bar_arready;
  wire [7:0] s_bar_rid;
  wire [63:0] s_bar_rdata;
  wire [1:0] s_bar_rresp;
  wire s_bar_rlast;
  wire s_bar_rvalid;
  wire [7:0] m_host_awid;
  wire [63:0] m_host_awaddr;
  wire [7:0] m_host_awlen;
  wire [2:0] m_host_awsize;
  wire [1:0] m_host_awburst;
  wire [3:0] m_host_awcache;
  wire [2:0] m_host_awprot;
  wire m_host_awvalid;
  wire [255:0] m_host_wdata;
  wire [31:0] m_host_wstrb;
  wire m_host_wlast;
  wire m_host_wvalid;
  wire m_host_bready;
  wire [7:0] m_host_arid;
  wire [63:0] m_host_araddr;
  wire [7:0] m_host_arlen;
  wire [2:0] m_host_arsize;
  wire [1:0] m_host_arburst;
  wire [3:0] m_host_arcache;
  wire [2:0] m_host_arprot;
  wire m_host_arvalid;
  wire m_host_rready;
  wire msix_valid;
  wire [63:0] msix_addr;
  wire [31:0] msix_data;
  wire flr_done;
  wire [127:0] m_mreq_tdata;
  wire m_mreq_tlast;
  wire m_mreq_tvalid;
  wire s_msts_tready;
  wire s_buf_awready;
  wire s_buf_wready;
  wire [5:0] s_buf_bid;
  wire [1:0] s_buf_bresp;
  wire s_buf_bvalid;
  wire s_buf_arready;
  wire [5:0] s_buf_rid;
  wire [255:0] s_buf_rdata;
  wire [1:0] s_buf_rresp;
  wire s_buf_rlast;
  wire s_buf_rvalid;
  wire apb_pready;
  wire [31:0] apb_prdata;
  wire apb_pslverr;
  wire fw_irq;
  wire pm_quiesce_ack;
  wire [9:0] pm_clk_en;

  // Design with idle inputs
  kh_nvme u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .s_bar_awid_i('0),
      .s_bar_awaddr_i('0),
      .s_bar_awlen_i('0),
      .s_bar_awsize_i('0),
      .s_bar_awburst_i('0),
      .s_bar_awvalid_i(1'b0),
      .s_bar_awready_o(s_bar_awready),
      .s_bar_wdata_i('0),
      .s_bar_wstrb_i('0),
      .s_bar_wlast_i(1'b0),
      .s_bar_wvalid_i(1'b0),
      .s_bar_wready_o(s_bar_wready),
      .s_bar_bid_o(s_bar_bid),
      .s_bar_bresp_o(s_bar_bresp),
      .s_bar_bvalid_o(s_bar_bvalid),
      .s_bar_bready_i(1'b1),
      .s_bar_arid_i('0),
      .s_bar_araddr_i('0),
      .s_bar_arlen_i('0),
      .s_bar_arsize_i('0),
      .s_bar_arburst_i('0),
      .s_bar_arvalid_i(1'b0),
      .s_bar_arready_o(s_bar_arready),
      .s_bar_rid_o(s_bar_rid),
      .s_bar_rdata_o(s_bar_rdata),
      .s_bar_rresp_o(s_bar_rresp),
      .s_bar_rlast_o(s_bar_rlast),
      .s_bar_rvalid_o(s_bar_rvalid),
      .s_bar_rready_i(1'b1),
      .m_host_awid_o(m_host_awid),
      .m_host_awaddr_o(m_host_awaddr),
      .m_host_awlen_o(m_host_awlen),
      .m_host_awsize_o(m_host_awsize),
      .m_host_awburst_o(m_host_awburst),
      .m_host_awcache_o(m_host_awcache),
      .m_host_awprot_o(m_host_awprot),
      .m_host_awvalid_o(m_host_awvalid),
      .m_host_awready_i(1'b1),
      .m_host_wdata_o(m_host_wdata),
      .m_host_wstrb_o(m_host_wstrb),
      .m_host_wlast_o(m_host_wlast),
      .m_host_wvalid_o(m_host_wvalid),
      .m_host_wready_i(1'b1),
      .m_host_bid_i('0),
      .m_host_bresp_i('0),
      .m_host_bvalid_i(1'b0),
      .m_host_bready_o(m_host_bready),
      .m_host_arid_o(m_host_arid),
      .m_host_araddr_o(m_host_araddr),
      .m_host_arlen_o(m_host_arlen),
      .m_host_arsize_o(m_host_arsize),
      .m_host_arburst_o(m_host_arburst),
      .m_host_arcache_o(m_host_arcache),
      .m_host_arprot_o(m_host_arprot),
      .m_host_arvalid_o(m_host_arvalid),
      .m_host_arready_i(1'b1),
      .m_host_rid_i('0),
      .m_host_rdata_i('0),
      .m_host_rresp_i('0),
      .m_host_rlast_i(1'b0),
      .m_host_rvalid_i(1'b0),
      .m_host_rready_o(m_host_rready),
      .msix_valid_o(msix_valid),
      .msix_addr_o(msix_addr),
      .msix_data_o(msix_data),
      .msix_ready_i(1'b1),
      .msix_enable_i(1'b0),
      .msix_func_mask_i(1'b0),
      .bus_master_en_i(1'b1),
      .flr_req_i(1'b0),
      .flr_done_o(flr_done),
      .m_mreq_tdata_o(m_mreq_tdata),
      .m_mreq_tlast_o(m_mreq_tlast),
      .m_mreq_tvalid_o(m_mreq_tvalid),
      .m_mreq_tready_i(1'b1),
      .s_msts_tdata_i('0),
      .s_msts_tlast_i(1'b0),
      .s_msts_tvalid_i(1'b0),
      .s_msts_tready_o(s_msts_tready),
      .s_buf_awid_i('0),
      .s_buf_awaddr_i('0),
      .s_buf_awlen_i('0),
      .s_buf_awsize_i('0),
      .s_buf_awburst_i('0),
      .s_buf_awvalid_i(1'b0),
      .s_buf_awready_o(s_buf_awready),
      .s_buf_wdata_i('0),
      .s_buf_wstrb_i('0),
      .s_buf_wlast_i(1'b0),
      .s_buf_wvalid_i(1'b0),
      .s_buf_wready_o(s_buf_wready),
      .s_buf_bid_o(s_buf_bid),
      .s_buf_bresp_o(s_buf_bresp),
      .s_buf_bvalid_o(s_buf_bvalid),
      .s_buf_bready_i(1'b1),
      .s_buf_arid_i('0),
      .s_buf_araddr_i('0),
      .s_buf_arlen_i('0),
      .s_buf_arsize_i('0),
      .s_buf_arburst_i('0),
      .s_buf_arvalid_i(1'b0),
      .s_buf_arready_o(s_buf_arready),
      .s_buf_rid_o(s_buf_rid),
      .s_buf_rdata_o(s_buf_rdata),
      .s_buf_rresp_o(s_buf_rresp),
      .s_buf_rlast_o(s_buf_rlast),
      .s_buf_rvalid_o(s_buf_rvalid),
      .s_buf_rready_i(1'b1),
      .apb_paddr_i('0),
      .apb_psel_i(1'b0),
      .apb_penable_i(1'b0),
      .apb_pwrite_i(1'b0),
      .apb_pwdata_i('0),
      .apb_pstrb_i('0),
      .apb_pprot_i('0),
      .apb_pready_o(apb_pready),
      .apb_prdata_o(apb_prdata),
      .apb_pslverr_o(apb_pslverr),
      .fw_irq_o(fw_irq),
      .pm_quiesce_req_i(1'b0),
      .pm_quiesce_ack_o(pm_quiesce_ack),
      .pm_clk_en_o(pm_clk_en),
      .dft_test_en_i(1'b0)
  );

  // Group the outputs
  wire [9:0] clock_enables = pm_clk_en;
  wire [1087:0] payload = {
    s_bar_bid,
    s_bar_bresp,
    s_bar_rid,
    s_bar_rdata,
    s_bar_rresp,
    s_bar_rlast,
    m_host_awid,
    m_host_awaddr,
    m_host_awlen,
    m_host_awsize,
    m_host_awburst,
    m_host_awcache,
    m_host_awprot,
    m_host_wdata,
    m_host_wstrb,
    m_host_wlast,
    m_host_arid,
    m_host_araddr,
    m_host_arlen,
    m_host_arsize,
    m_host_arburst,
    m_host_arcache,
    m_host_arprot,
    msix_addr,
    msix_data,
    m_mreq_tdata,
    m_mreq_tlast,
    s_buf_bid,
    s_buf_bresp,
    s_buf_rid,
    s_buf_rdata,
    s_buf_rresp,
    s_buf_rlast,
    apb_prdata
  };

  // Name every control output that is not 0 or 1
  function automatic string unknown_controls();
    string names = "";
    if ($isunknown(s_bar_awready)) names = {names, " s_bar_awready_o"};
    if ($isunknown(s_bar_wready)) names = {names, " s_bar_wready_o"};
    if ($isunknown(s_bar_bvalid)) names = {names, " s_bar_bvalid_o"};
    if ($isunknown(s_bar_arready)) names = {names, " s_bar_arready_o"};
    if ($isunknown(s_bar_rvalid)) names = {names, " s_bar_rvalid_o"};
    if ($isunknown(m_host_awvalid)) names = {names, " m_host_awvalid_o"};
    if ($isunknown(m_host_wvalid)) names = {names, " m_host_wvalid_o"};
    if ($isunknown(m_host_bready)) names = {names, " m_host_bready_o"};
    if ($isunknown(m_host_arvalid)) names = {names, " m_host_arvalid_o"};
    if ($isunknown(m_host_rready)) names = {names, " m_host_rready_o"};
    if ($isunknown(msix_valid)) names = {names, " msix_valid_o"};
    if ($isunknown(flr_done)) names = {names, " flr_done_o"};
    if ($isunknown(m_mreq_tvalid)) names = {names, " m_mreq_tvalid_o"};
    if ($isunknown(s_msts_tready)) names = {names, " s_msts_tready_o"};
    if ($isunknown(s_buf_awready)) names = {names, " s_buf_awready_o"};
    if ($isunknown(s_buf_wready)) names = {names, " s_buf_wready_o"};
    if ($isunknown(s_buf_bvalid)) names = {names, " s_buf_bvalid_o"};
    if ($isunknown(s_buf_arready)) names = {names, " s_buf_arready_o"};
    if ($isunknown(s_buf_rvalid)) names = {names, " s_buf_rvalid_o"};
    if ($isunknown(apb_pready)) names = {names, " apb_pready_o"};
    if ($isunknown(apb_pslverr)) names = {names, " apb_pslverr_o"};
    if ($isunknown(fw_irq)) names = {names, " fw_irq_o"};
    if ($isunknown(pm_quiesce_ack)) names = {names, " pm_quiesce_ack_o"};
    if ($isunknown(clock_enables)) names = {names, $sformatf(" pm_clk_en_o=%b", clock_enables)};
    return names;
  endfunction

  // Count unknown payload bits, which are reported but allowed
  function automatic int unsigned unknown_payload_bits();
    int unsigned count = 0;
    for (int unsigned i = 0; i < $bits(payload); i++) begin
      if ($isunknown(payload[i])) count++;
    end
    return count;
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  initial begin
    string bad;
    int unsigned failures;
    int unsigned payload_max;

    failures = 0;
    payload_max = 0;

    // Run from unknown state with rst_ni high
    rst_n = 1'b1;
    repeat (CyclesBefore) @(posedge clk);
    bad = unknown_controls();
    if (bad == "") bad = " none";
    $display("gates: %0d cycles from unknown state, unknown control outputs:%s", CyclesBefore, bad);

    // Assert reset and check that it clears the control outputs
    @(negedge clk);
    rst_n = 1'b0;
    repeat (CyclesInReset) @(posedge clk);
    #0.1;
    bad = unknown_controls();
    if (bad != "") begin
      $display("gates: ERROR unknown in reset:%s", bad);
      failures++;
    end else begin
      $display("gates: every control output known after %0d cycles in reset", CyclesInReset);
    end

    // Release reset and check every cycle once the synchronizer has let go
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 1; cycle <= CyclesAfter; cycle++) begin
      @(posedge clk);
      #0.1;
      if (cycle >= SettleCycles) begin
        bad = unknown_controls();
        if (bad != "" && failures < 10) begin
          $display("gates: ERROR unknown %0d cycles after reset:%s", cycle, bad);
          failures++;
        end
        if (unknown_payload_bits() > payload_max) payload_max = unknown_payload_bits();
      end
      if (cycle % 500 == 0) $display("gates: %0d cycles after reset", cycle);
    end
    $display("gates: at most %0d of %0d payload output bits unknown after reset (allowed)",
             payload_max, $bits(payload));
    $display("gates: pm_clk_en_o %b, apb_pready_o %b, s_bar_awready_o %b", clock_enables, apb_pready,
             s_bar_awready);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

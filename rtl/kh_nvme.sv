// Khanka-NVMe top level

module kh_nvme
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // BAR0 AXI4 slave
    input  logic [  BarIdW-1:0] s_bar_awid_i,
    input  logic [BarAddrW-1:0] s_bar_awaddr_i,
    input  logic [         7:0] s_bar_awlen_i,
    input  logic [         2:0] s_bar_awsize_i,
    input  logic [         1:0] s_bar_awburst_i,
    input  logic                s_bar_awvalid_i,
    output logic                s_bar_awready_o,
    input  logic [        63:0] s_bar_wdata_i,
    input  logic [         7:0] s_bar_wstrb_i,
    input  logic                s_bar_wlast_i,
    input  logic                s_bar_wvalid_i,
    output logic                s_bar_wready_o,
    output logic [  BarIdW-1:0] s_bar_bid_o,
    output logic [         1:0] s_bar_bresp_o,
    output logic                s_bar_bvalid_o,
    input  logic                s_bar_bready_i,
    input  logic [  BarIdW-1:0] s_bar_arid_i,
    input  logic [BarAddrW-1:0] s_bar_araddr_i,
    input  logic [         7:0] s_bar_arlen_i,
    input  logic [         2:0] s_bar_arsize_i,
    input  logic [         1:0] s_bar_arburst_i,
    input  logic                s_bar_arvalid_i,
    output logic                s_bar_arready_o,
    output logic [  BarIdW-1:0] s_bar_rid_o,
    output logic [        63:0] s_bar_rdata_o,
    output logic [         1:0] s_bar_rresp_o,
    output logic                s_bar_rlast_o,
    output logic                s_bar_rvalid_o,
    input  logic                s_bar_rready_i,

    // Host memory AXI4 master
    output logic [  HostIdW-1:0] m_host_awid_o,
    output logic [   HaddrW-1:0] m_host_awaddr_o,
    output logic [          7:0] m_host_awlen_o,
    output logic [          2:0] m_host_awsize_o,
    output logic [          1:0] m_host_awburst_o,
    output logic [          3:0] m_host_awcache_o,
    output logic [          2:0] m_host_awprot_o,
    output logic                 m_host_awvalid_o,
    input  logic                 m_host_awready_i,
    output logic [    BeatW-1:0] m_host_wdata_o,
    output logic [BeatBytes-1:0] m_host_wstrb_o,
    output logic                 m_host_wlast_o,
    output logic                 m_host_wvalid_o,
    input  logic                 m_host_wready_i,
    input  logic [  HostIdW-1:0] m_host_bid_i,
    input  logic [          1:0] m_host_bresp_i,
    input  logic                 m_host_bvalid_i,
    output logic                 m_host_bready_o,
    output logic [  HostIdW-1:0] m_host_arid_o,
    output logic [   HaddrW-1:0] m_host_araddr_o,
    output logic [          7:0] m_host_arlen_o,
    output logic [          2:0] m_host_arsize_o,
    output logic [          1:0] m_host_arburst_o,
    output logic [          3:0] m_host_arcache_o,
    output logic [          2:0] m_host_arprot_o,
    output logic                 m_host_arvalid_o,
    input  logic                 m_host_arready_i,
    input  logic [  HostIdW-1:0] m_host_rid_i,
    input  logic [    BeatW-1:0] m_host_rdata_i,
    input  logic [          1:0] m_host_rresp_i,
    input  logic                 m_host_rlast_i,
    input  logic                 m_host_rvalid_i,
    output logic                 m_host_rready_o,

    // MSI-X message write port
    output logic        msix_valid_o,
    output logic [63:0] msix_addr_o,
    output logic [31:0] msix_data_o,
    input  logic        msix_ready_i,
    input  logic        msix_enable_i,
    input  logic        msix_func_mask_i,

    // PCIe function state
    input  logic bus_master_en_i,
    input  logic flr_req_i,
    output logic flr_done_o,

    // Media request stream
    output logic [MediaW-1:0] m_mreq_tdata_o,
    output logic              m_mreq_tlast_o,
    output logic              m_mreq_tvalid_o,
    input  logic              m_mreq_tready_i,

    // Media status stream
    input  logic [MediaW-1:0] s_msts_tdata_i,
    input  logic              s_msts_tlast_i,
    input  logic              s_msts_tvalid_i,
    output logic              s_msts_tready_o,

    // Buffer AXI4 slave for the back-end DMA
    input  logic [    BsIdW-1:0] s_buf_awid_i,
    input  logic [  BsAddrW-1:0] s_buf_awaddr_i,
    input  logic [          7:0] s_buf_awlen_i,
    input  logic [          2:0] s_buf_awsize_i,
    input  logic [          1:0] s_buf_awburst_i,
    input  logic                 s_buf_awvalid_i,
    output logic                 s_buf_awready_o,
    input  logic [    BeatW-1:0] s_buf_wdata_i,
    input  logic [BeatBytes-1:0] s_buf_wstrb_i,
    input  logic                 s_buf_wlast_i,
    input  logic                 s_buf_wvalid_i,
    output logic                 s_buf_wready_o,
    output logic [    BsIdW-1:0] s_buf_bid_o,
    output logic [          1:0] s_buf_bresp_o,
    output logic                 s_buf_bvalid_o,
    input  logic                 s_buf_bready_i,
    input  logic [    BsIdW-1:0] s_buf_arid_i,
    input  logic [  BsAddrW-1:0] s_buf_araddr_i,
    input  logic [          7:0] s_buf_arlen_i,
    input  logic [          2:0] s_buf_arsize_i,
    input  logic [          1:0] s_buf_arburst_i,
    input  logic                 s_buf_arvalid_i,
    output logic                 s_buf_arready_o,
    output logic [    BsIdW-1:0] s_buf_rid_o,
    output logic [    BeatW-1:0] s_buf_rdata_o,
    output logic [          1:0] s_buf_rresp_o,
    output logic                 s_buf_rlast_o,
    output logic                 s_buf_rvalid_o,
    input  logic                 s_buf_rready_i,

    // Firmware APB4
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [        31:0] apb_pwdata_i,
    input  logic [         3:0] apb_pstrb_i,
    input  logic [         2:0] apb_pprot_i,
    output logic                apb_pready_o,
    output logic [        31:0] apb_prdata_o,
    output logic                apb_pslverr_o,
    output logic                fw_irq_o,

    // Power management
    input  logic                pm_quiesce_req_i,
    output logic                pm_quiesce_ack_o,
    output logic [NumGated-1:0] pm_clk_en_o,
    input  logic                dft_test_en_i
);

  localparam int unsigned NumQ = Cfg.num_queues;
  localparam int unsigned NumT = Cfg.num_tags;
  localparam int unsigned FwHdrW = 3;

  // --------------------------------------------------------------------------
  // Reset and clocks
  // --------------------------------------------------------------------------

  logic rst_n;
  logic [NumGated-1:0] clk_en;
  logic [NumGated-1:0] unit_clk;
  logic [NumGated-1:0] unit_busy;
  logic media_fill_out;
  logic media_fill_out_raw;
  logic p0_end;
  logic p0_end_raw;
  logic p0_end_fill;
  logic p0_end_fill_raw;
  logic pi_chunk_in;
  logic pi_chunk_out;
  logic [NumGated-1:0] unit_wake;

  kh_rst_sync u_rst_sync (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .test_en_i (dft_test_en_i),
      .rst_no    (rst_n)
  );

  for (genvar u = 0; u < NumGated; u++) begin : g_clk_gate
    kh_clk_gate u_clk_gate (
        .clk_i     (clk_i),
        .en_i      (clk_en[u]),
        .test_en_i (dft_test_en_i),
        .clk_o     (unit_clk[u])
    );
  end

  // --------------------------------------------------------------------------
  // Port structs
  // --------------------------------------------------------------------------

  bar_req_t bar_req;
  bar_rsp_t bar_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  bs_req_t bs_req;
  bs_rsp_t bs_rsp;
  axi_rd_req_t host_rd_req;
  axi_rd_rsp_t host_rd_rsp;
  axi_wr_req_t host_wr_req;
  axi_wr_rsp_t host_wr_rsp;

  // Pack BAR0
  assign bar_req.aw.id = s_bar_awid_i;
  assign bar_req.aw.addr = s_bar_awaddr_i;
  assign bar_req.aw.len = s_bar_awlen_i;
  assign bar_req.aw.size = s_bar_awsize_i;
  assign bar_req.aw.burst = s_bar_awburst_i;
  assign bar_req.aw_valid = s_bar_awvalid_i;
  assign bar_req.w.data = s_bar_wdata_i;
  assign bar_req.w.strb = s_bar_wstrb_i;
  assign bar_req.w.last = s_bar_wlast_i;
  assign bar_req.w_valid = s_bar_wvalid_i;
  assign bar_req.b_ready = s_bar_bready_i;
  assign bar_req.ar.id = s_bar_arid_i;
  assign bar_req.ar.addr = s_bar_araddr_i;
  assign bar_req.ar.len = s_bar_arlen_i;
  assign bar_req.ar.size = s_bar_arsize_i;
  assign bar_req.ar.burst = s_bar_arburst_i;
  assign bar_req.ar_valid = s_bar_arvalid_i;
  assign bar_req.r_ready = s_bar_rready_i;
  assign s_bar_awready_o = bar_rsp.aw_ready;
  assign s_bar_wready_o = bar_rsp.w_ready;
  assign s_bar_bid_o = bar_rsp.b.id;
  assign s_bar_bresp_o = bar_rsp.b.resp;
  assign s_bar_bvalid_o = bar_rsp.b_valid;
  assign s_bar_arready_o = bar_rsp.ar_ready;
  assign s_bar_rid_o = bar_rsp.r.id;
  assign s_bar_rdata_o = bar_rsp.r.data;
  assign s_bar_rresp_o = bar_rsp.r.resp;
  assign s_bar_rlast_o = bar_rsp.r.last;
  assign s_bar_rvalid_o = bar_rsp.r_valid;

  // Pack APB
  assign apb_req.paddr = apb_paddr_i;
  assign apb_req.psel = apb_psel_i;
  assign apb_req.penable = apb_penable_i;
  assign apb_req.pwrite = apb_pwrite_i;
  assign apb_req.pwdata = apb_pwdata_i;
  assign apb_req.pstrb = apb_pstrb_i;
  assign apb_req.pprot = apb_pprot_i;
  assign apb_pready_o = apb_rsp.pready;
  assign apb_prdata_o = apb_rsp.prdata;
  assign apb_pslverr_o = apb_rsp.pslverr;

  // Pack the buffer slave
  assign bs_req.aw.id = s_buf_awid_i;
  assign bs_req.aw.addr = s_buf_awaddr_i;
  assign bs_req.aw.len = s_buf_awlen_i;
  assign bs_req.aw.size = s_buf_awsize_i;
  assign bs_req.aw.burst = s_buf_awburst_i;
  assign bs_req.aw_valid = s_buf_awvalid_i;
  assign bs_req.w.data = s_buf_wdata_i;
  assign bs_req.w.strb = s_buf_wstrb_i;
  assign bs_req.w.last = s_buf_wlast_i;
  assign bs_req.w_valid = s_buf_wvalid_i;
  assign bs_req.b_ready = s_buf_bready_i;
  assign bs_req.ar.id = s_buf_arid_i;
  assign bs_req.ar.addr = s_buf_araddr_i;
  assign bs_req.ar.len = s_buf_arlen_i;
  assign bs_req.ar.size = s_buf_arsize_i;
  assign bs_req.ar.burst = s_buf_arburst_i;
  assign bs_req.ar_valid = s_buf_arvalid_i;
  assign bs_req.r_ready = s_buf_rready_i;
  assign s_buf_awready_o = bs_rsp.aw_ready;
  assign s_buf_wready_o = bs_rsp.w_ready;
  assign s_buf_bid_o = bs_rsp.b.id;
  assign s_buf_bresp_o = bs_rsp.b.resp;
  assign s_buf_bvalid_o = bs_rsp.b_valid;
  assign s_buf_arready_o = bs_rsp.ar_ready;
  assign s_buf_rid_o = bs_rsp.r.id;
  assign s_buf_rdata_o = bs_rsp.r.data;
  assign s_buf_rresp_o = bs_rsp.r.resp;
  assign s_buf_rlast_o = bs_rsp.r.last;
  assign s_buf_rvalid_o = bs_rsp.r_valid;

  // Pack the host master
  assign m_host_awid_o = host_wr_req.aw.id;
  assign m_host_awaddr_o = host_wr_req.aw.addr;
  assign m_host_awlen_o = host_wr_req.aw.len;
  assign m_host_awsize_o = host_wr_req.aw.size;
  assign m_host_awburst_o = host_wr_req.aw.burst;
  assign m_host_awcache_o = host_wr_req.aw.cache;
  assign m_host_awprot_o = host_wr_req.aw.prot;
  assign m_host_awvalid_o = host_wr_req.aw_valid;
  assign m_host_wdata_o = host_wr_req.w.data;
  assign m_host_wstrb_o = host_wr_req.w.strb;
  assign m_host_wlast_o = host_wr_req.w.last;
  assign m_host_wvalid_o = host_wr_req.w_valid;
  assign m_host_bready_o = host_wr_req.b_ready;
  assign host_wr_rsp.aw_ready = m_host_awready_i;
  assign host_wr_rsp.w_ready = m_host_wready_i;
  assign host_wr_rsp.b.id = m_host_bid_i;
  assign host_wr_rsp.b.resp = m_host_bresp_i;
  assign host_wr_rsp.b_valid = m_host_bvalid_i;
  assign m_host_arid_o = host_rd_req.ar.id;
  assign m_host_araddr_o = host_rd_req.ar.addr;
  assign m_host_arlen_o = host_rd_req.ar.len;
  assign m_host_arsize_o = host_rd_req.ar.size;
  assign m_host_arburst_o = host_rd_req.ar.burst;
  assign m_host_arcache_o = host_rd_req.ar.cache;
  assign m_host_arprot_o = host_rd_req.ar.prot;
  assign m_host_arvalid_o = host_rd_req.ar_valid;
  assign m_host_rready_o = host_rd_req.r_ready;
  assign host_rd_rsp.ar_ready = m_host_arready_i;
  assign host_rd_rsp.r.id = m_host_rid_i;
  assign host_rd_rsp.r.data = m_host_rdata_i;
  assign host_rd_rsp.r.resp = m_host_rresp_i;
  assign host_rd_rsp.r.last = m_host_rlast_i;
  assign host_rd_rsp.r_valid = m_host_rvalid_i;

  // --------------------------------------------------------------------------
  // Nets between units
  // --------------------------------------------------------------------------

  // Firmware windows and MSI-X table window
  kh_rb_req_t [7:1] win_req;
  kh_rb_rsp_t [7:1] win_rsp;
  logic [7:1] win_irq;
  kh_msix_req_t msix_tbl_req;
  kh_msix_rsp_t msix_tbl_rsp;

  // Pointer file
  logic [NumQ-1:0] sq_nonempty;
  logic [NumQ-1:0] cq_room;
  logic [QidW-1:0] sq_rd_qid;
  logic [QptrW-1:0] sq_rd_tail;
  logic [QptrW-1:0] sq_rd_head;
  logic [QidW-1:0] cq_free_qid;
  logic [QptrW-1:0] cq_free;
  logic [QidW-1:0] cq_rd_qid;
  logic [QptrW-1:0] cq_rd_head;
  logic [QptrW-1:0] cq_rd_tail;
  logic [QidW-1:0] sqhd_qid;
  logic [QptrW-1:0] sqhd;
  kh_ptr_wr_t sq_head_wr;
  kh_ptr_wr_t cq_tail_wr;
  logic sq_db;
  logic cq_db;
  kh_ptr_wr_t cq_head_wr;
  logic sq_cq_wait;
  logic sq_ready_wake;
  logic fetch_en;

  // Queue configuration
  kh_qcfg_t sq_cfg;
  logic sq_cfg_valid;
  logic sq_cfg_ready;
  kh_qcfg_t cq_cfg;
  logic cq_cfg_valid;
  logic cq_cfg_ready;

  // Power and reset control
  kh_pm_ctl_t pm_ctl;
  logic unit_clr;
  logic drain_req;
  logic drain_done;
  logic [StampW-1:0] tb_now;
  logic tb_tick;

  // Fetch and command path
  kh_sqe_t [NumSqeKinds-1:0] sqe;
  logic [NumSqeKinds-1:0] sqe_valid;
  logic [NumSqeKinds-1:0] sqe_ready;
  kh_walk_job_t walk_job;
  logic walk_job_valid;
  logic walk_job_ready;
  kh_media_job_t media_job;
  logic media_job_valid;
  logic media_job_ready;
  logic [2:0] media_room;
  kh_arb_set_t arb_set;
  logic [NumQ-1:0][1:0] sq_prio;
  logic [NumT-1:0] cancel;
  logic media_cancel;

  // Events into kh_cmdctx
  kh_evt_t [NumEvtSrc-1:0] evt;
  logic [NumEvtSrc-1:0] evt_valid;
  logic [NumEvtSrc-1:0] evt_ready;
  logic dmard_evt_valid;
  logic dmard_evt_ready;
  logic dmard_evt_hold_q;
  logic dmard_evt_shown_q;
  logic dmard_evt_admin;
  logic dmard_evt_held;
  // Only the firmware flag and tag of a header are read here
  /* verilator lint_off UNUSEDSIGNAL */
  kh_chunk_hdr_t dmard_hdr;
  kh_chunk_hdr_t p0_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fw_hdr_in;
  logic fw_hdr_out;
  logic [FwHdrW-1:0] fw_hdr_count_q;
  logic buf_fw_hold;

  // Completion path
  kh_cpl_req_t cpl_req;
  logic cpl_req_valid;
  logic cpl_req_ready;
  kh_tag_ret_t tag_ret;
  logic tag_ret_valid;
  logic tag_ret_ready;
  kh_tag_ret_t sq_ret;
  logic sq_ret_valid;
  logic sq_ret_ready;
  kh_cq_post_t cq_post;
  logic cq_post_valid;
  logic cq_post_ready;
  kh_irq_evt_t irq_evt;
  logic irq_evt_valid;
  logic irq_evt_ready;
  kh_msix_msg_t msix_msg;
  logic irq_timer_run;
  logic irq_pending_open;

  // Walkers
  kh_walker_bind_t walker_bind;
  logic walker_bind_valid;
  logic walker_bind_ready;
  kh_rd_chunk_t rd_chunk;
  logic rd_chunk_valid;
  logic rd_chunk_ready;
  logic [(1<<WalkerW)-1:0] rd_chunk_room;
  kh_seg_t seg_rd;
  logic seg_rd_valid;
  logic seg_rd_ready;
  kh_seg_t seg_wr;
  logic seg_wr_valid;
  logic seg_wr_ready;
  kh_walker_rel_t rel_rd;
  logic rel_rd_valid;
  logic rel_rd_ready;
  kh_walker_rel_t rel_wr;
  logic rel_wr_valid;
  logic rel_wr_ready;

  // Streams
  kh_beat_t dmard_beat;
  logic dmard_beat_valid;
  logic dmard_beat_ready;
  kh_beat_t p0_beat;
  logic p0_beat_valid;
  logic p0_beat_ready;
  kh_beat_t p1_beat;
  logic p1_beat_valid;
  logic p1_beat_ready;
  kh_beat_t dmawr_beat;
  logic dmawr_beat_valid;
  logic dmawr_beat_ready;
  kh_chunk_rd_t chunk_rd;
  logic chunk_rd_valid;
  logic chunk_rd_ready;
  logic host_read;

  // Slots
  kh_slot_fill_t slot_fill;
  logic slot_fill_valid;
  logic slot_fill_ready;
  kh_slot_req_t slot_req;
  logic slot_req_valid;
  logic slot_req_ready;
  kh_slot_rsp_t slot_rsp;
  logic slot_rsp_valid;
  logic slot_rsp_ready;

  // Host AXI clients
  axi_rd_req_t [2:0] rd_client_req;
  axi_rd_rsp_t [2:0] rd_client_rsp;
  axi_wr_req_t [1:0] wr_client_req;
  axi_wr_rsp_t [1:0] wr_client_rsp;
  // Ready outputs of gated units before masking
  logic msts_tready_raw;
  logic sq_cfg_ready_raw;
  logic cq_post_ready_raw;
  logic sq_ret_ready_raw;
  logic [NumSqeKinds-1:0] sqe_ready_raw;
  logic [NumEvtSrc-1:0] evt_ready_raw;
  logic tag_ret_ready_raw;
  logic walk_job_ready_raw;
  logic rd_chunk_ready_raw;
  logic rel_rd_ready_raw;
  logic rel_wr_ready_raw;
  logic seg_rd_ready_raw;
  logic dmard_beat_ready_raw;
  logic p1_beat_ready_raw;
  logic p0_beat_ready_raw;
  logic chunk_rd_ready_raw;
  logic slot_req_ready_raw;
  logic seg_wr_ready_raw;
  logic dmawr_beat_ready_raw;
  logic media_job_ready_raw;
  logic walker_bind_ready_raw;
  logic slot_fill_ready_raw;
  logic slot_rsp_ready_raw;
  logic cq_cfg_ready_raw;
  logic cpl_req_ready_raw;
  logic irq_evt_ready_raw;
  axi_rd_req_t [2:0] rd_client_raw;
  axi_wr_req_t [1:0] wr_client_raw;
  kh_rb_rsp_t [7:1] win_rsp_raw;
  kh_msix_rsp_t msix_tbl_rsp_raw;
  bs_rsp_t bs_rsp_raw;

  // --------------------------------------------------------------------------
  // Host AXI multiplexers
  // --------------------------------------------------------------------------

  kh_axi_rd_mux #(
      .NumClients (3),
      .req_t      (axi_rd_req_t),
      .rsp_t      (axi_rd_rsp_t)
  ) u_axi_rd_mux (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .bus_master_en_i (bus_master_en_i),
      .client_req_i    (rd_client_req),
      .client_rsp_o    (rd_client_rsp),
      .host_req_o      (host_rd_req),
      .host_rsp_i      (host_rd_rsp)
  );

  kh_axi_wr_mux #(
      .NumClients (2),
      .req_t      (axi_wr_req_t),
      .rsp_t      (axi_wr_rsp_t)
  ) u_axi_wr_mux (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .bus_master_en_i (bus_master_en_i),
      .client_req_i    (wr_client_req),
      .client_rsp_o    (wr_client_rsp),
      .host_req_o      (host_wr_req),
      .host_rsp_i      (host_wr_rsp)
  );

  // --------------------------------------------------------------------------
  // Always-on units
  // --------------------------------------------------------------------------

  kh_regs #(
      .Cfg (Cfg)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .pm_ctl_i         (pm_ctl),
      .clr_i            (unit_clr),
      .bar_req_i        (bar_req),
      .bar_rsp_o        (bar_rsp),
      .apb_req_i        (apb_req),
      .apb_rsp_o        (apb_rsp),
      .fw_irq_o         (fw_irq_o),
      .win_req_o        (win_req),
      .win_rsp_i        (win_rsp),
      .win_irq_i        (win_irq),
      .msix_req_o       (msix_tbl_req),
      .msix_rsp_i       (msix_tbl_rsp),
      .sq_nonempty_o    (sq_nonempty),
      .sq_rd_qid_i      (sq_rd_qid),
      .sq_rd_tail_o     (sq_rd_tail),
      .sq_rd_head_o     (sq_rd_head),
      .sq_head_wr_i     (sq_head_wr),
      .cq_room_o        (cq_room),
      .cq_free_qid_i    (cq_free_qid),
      .cq_free_o        (cq_free),
      .cq_rd_qid_i      (cq_rd_qid),
      .cq_rd_head_o     (cq_rd_head),
      .cq_rd_tail_o     (cq_rd_tail),
      .cq_tail_wr_i     (cq_tail_wr),
      .sqhd_qid_i       (sqhd_qid),
      .sqhd_o           (sqhd),
      .cq_head_wr_o     (cq_head_wr),
      .sq_db_o          (sq_db),
      .cq_db_o          (cq_db),
      .fetch_en_o       (fetch_en),
      .sq_cfg_o         (sq_cfg),
      .sq_cfg_valid_o   (sq_cfg_valid),
      .sq_cfg_ready_i   (sq_cfg_ready),
      .cq_cfg_o         (cq_cfg),
      .cq_cfg_valid_o   (cq_cfg_valid),
      .cq_cfg_ready_i   (cq_cfg_ready),
      .drain_req_o      (drain_req),
      .drain_done_i     (drain_done)
  );

  kh_pm #(
      .Cfg (Cfg)
  ) u_pm (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .busy_i             (unit_busy),
      .wake_i             (unit_wake),
      .clk_en_o           (clk_en),
      .pm_ctl_o           (pm_ctl),
      .clr_o              (unit_clr),
      .drain_req_i        (drain_req),
      .drain_done_o       (drain_done),
      .flr_req_i          (flr_req_i),
      .flr_done_o         (flr_done_o),
      .quiesce_req_i      (pm_quiesce_req_i),
      .quiesce_ack_o      (pm_quiesce_ack_o),
      .tb_now_o           (tb_now),
      .tb_tick_o          (tb_tick),
      .dft_test_en_i      (dft_test_en_i),
      .rb_req_i           (win_req[ApbWinPm]),
      .rb_rsp_o           (win_rsp_raw[ApbWinPm]),
      .irq_o              (win_irq[ApbWinPm])
  );

  assign pm_clk_en_o = clk_en;

  // --------------------------------------------------------------------------
  // Clock-gated units
  // --------------------------------------------------------------------------

  kh_sqarb #(
      .Cfg (Cfg)
  ) u_sqarb (
      .clk_i           (unit_clk[UnitSqarb]),
      .rst_ni          (rst_n),
      .clr_i           (unit_clr),
      .busy_o          (unit_busy[UnitSqarb]),
      .ready_wake_o    (sq_ready_wake),
      .pm_ctl_i        (pm_ctl),
      .fetch_en_i      (fetch_en),
      .sq_cfg_i        (sq_cfg),
      .sq_cfg_valid_i  (sq_cfg_valid),
      .sq_cfg_ready_o (sq_cfg_ready_raw),
      .sq_nonempty_i   (sq_nonempty),
      .sq_rd_qid_o     (sq_rd_qid),
      .sq_rd_tail_i    (sq_rd_tail),
      .sq_rd_head_i    (sq_rd_head),
      .sq_head_wr_o    (sq_head_wr),
      .cq_free_qid_o   (cq_free_qid),
      .cq_free_i       (cq_free),
      .cq_head_wr_i    (cq_head_wr),
      .cq_wait_o       (sq_cq_wait),
      .axi_rd_req_o    (rd_client_raw[RdIdFetch]),
      .axi_rd_rsp_i    (rd_client_rsp[RdIdFetch]),
      .sqe_o           (sqe),
      .sqe_valid_o     (sqe_valid),
      .sqe_ready_i     (sqe_ready),
      .arb_set_o       (arb_set),
      .sq_prio_o       (sq_prio),
      .cq_post_i       (cq_post),
      .cq_post_valid_i (cq_post_valid),
      .cq_post_ready_o (cq_post_ready_raw),
      .sq_ret_i        (sq_ret),
      .sq_ret_valid_i  (sq_ret_valid),
      .sq_ret_ready_o (sq_ret_ready_raw),
      .rb_req_i        (win_req[ApbWinSqarb]),
      .rb_rsp_o        (win_rsp_raw[ApbWinSqarb]),
      .irq_o           (win_irq[ApbWinSqarb])
  );

  kh_cmdctx #(
      .Cfg (Cfg)
  ) u_cmdctx (
      .clk_i             (unit_clk[UnitCmdctx]),
      .rst_ni            (rst_n),
      .clr_i             (unit_clr),
      .busy_o            (unit_busy[UnitCmdctx]),
      .pm_ctl_i          (pm_ctl),
      .sqe_i             (sqe),
      .sqe_valid_i       (sqe_valid),
      .sqe_ready_o (sqe_ready_raw),
      .walk_job_o        (walk_job),
      .walk_job_valid_o  (walk_job_valid),
      .walk_job_ready_i  (walk_job_ready),
      .media_job_o       (media_job),
      .media_job_valid_o (media_job_valid),
      .media_job_ready_i (media_job_ready),
      .media_room_i      (media_room),
      .arb_set_i         (arb_set),
      .sq_prio_i         (sq_prio),
      .evt_i             (evt),
      .evt_valid_i       (evt_valid),
      .evt_ready_o (evt_ready_raw),
      .cpl_req_o         (cpl_req),
      .cpl_req_valid_o   (cpl_req_valid),
      .cpl_req_ready_i   (cpl_req_ready),
      .tag_ret_i         (tag_ret),
      .tag_ret_valid_i   (tag_ret_valid),
      .tag_ret_ready_o (tag_ret_ready_raw),
      .cancel_o          (cancel),
      .media_cancel_o    (media_cancel),
      .pi_chunk_in_i     (pi_chunk_in),
      .pi_chunk_out_i    (pi_chunk_out),
      .buf_chunk_out_i   (p0_end),
      .buf_fill_out_i    (p0_end_fill),
      .media_fill_out_i  (media_fill_out),
      .rb_req_i          (win_req[ApbWinCmdctx]),
      .rb_rsp_o          (win_rsp_raw[ApbWinCmdctx]),
      .irq_o             (win_irq[ApbWinCmdctx])
  );

  kh_ptrwalk #(
      .Cfg (Cfg)
  ) u_ptrwalk (
      .clk_i               (unit_clk[UnitPtrwalk]),
      .rst_ni              (rst_n),
      .clr_i               (unit_clr),
      .busy_o              (unit_busy[UnitPtrwalk]),
      .pm_ctl_i            (pm_ctl),
      .cancel_i            (cancel),
      .walk_job_i          (walk_job),
      .walk_job_valid_i    (walk_job_valid),
      .walk_job_ready_o (walk_job_ready_raw),
      .walker_bind_o       (walker_bind),
      .walker_bind_valid_o (walker_bind_valid),
      .walker_bind_ready_i (walker_bind_ready),
      .rd_chunk_i          (rd_chunk),
      .rd_chunk_valid_i    (rd_chunk_valid),
      .rd_chunk_ready_o (rd_chunk_ready_raw),
      .rd_chunk_room_o  (rd_chunk_room),
      .seg_rd_o            (seg_rd),
      .seg_rd_valid_o      (seg_rd_valid),
      .seg_rd_ready_i      (seg_rd_ready),
      .seg_wr_o            (seg_wr),
      .seg_wr_valid_o      (seg_wr_valid),
      .seg_wr_ready_i      (seg_wr_ready),
      .rel_rd_i            (rel_rd),
      .rel_rd_valid_i      (rel_rd_valid),
      .rel_rd_ready_o (rel_rd_ready_raw),
      .rel_wr_i            (rel_wr),
      .rel_wr_valid_i      (rel_wr_valid),
      .rel_wr_ready_o (rel_wr_ready_raw),
      .axi_rd_req_o        (rd_client_raw[RdIdList]),
      .axi_rd_rsp_i        (rd_client_rsp[RdIdList]),
      .evt_o               (evt[EvSrcPtrwalk]),
      .evt_valid_o         (evt_valid[EvSrcPtrwalk]),
      .evt_ready_i         (evt_ready[EvSrcPtrwalk])
  );

  kh_dmard #(
      .Cfg (Cfg)
  ) u_dmard (
      .clk_i        (unit_clk[UnitDmard]),
      .rst_ni       (rst_n),
      .clr_i        (unit_clr),
      .busy_o       (unit_busy[UnitDmard]),
      .pm_ctl_i     (pm_ctl),
      .cancel_i     (cancel),
      .seg_i        (seg_rd),
      .seg_valid_i  (seg_rd_valid),
      .seg_ready_o (seg_rd_ready_raw),
      .rel_o        (rel_rd),
      .rel_valid_o  (rel_rd_valid),
      .rel_ready_i  (rel_rd_ready),
      .axi_rd_req_o (rd_client_raw[RdIdDmard]),
      .axi_rd_rsp_i (rd_client_rsp[RdIdDmard]),
      .beat_o       (dmard_beat),
      .beat_valid_o (dmard_beat_valid),
      .beat_ready_i (dmard_beat_ready),
      .evt_o        (evt[EvSrcDmard]),
      .evt_valid_o  (dmard_evt_valid),
      .evt_ready_i  (dmard_evt_ready)
  );

  kh_pi #(
      .Cfg (Cfg)
  ) u_pi (
      .clk_i           (unit_clk[UnitPi]),
      .rst_ni          (rst_n),
      .clr_i           (unit_clr),
      .busy_o          (unit_busy[UnitPi]),
      .wr_beat_i       (dmard_beat),
      .wr_beat_valid_i (dmard_beat_valid),
      .wr_beat_ready_o (dmard_beat_ready_raw),
      .wr_beat_o       (p0_beat),
      .wr_beat_valid_o (p0_beat_valid),
      .wr_beat_ready_i (p0_beat_ready),
      .rd_beat_i       (p1_beat),
      .rd_beat_valid_i (p1_beat_valid),
      .rd_beat_ready_o (p1_beat_ready_raw),
      .rd_beat_o       (dmawr_beat),
      .rd_beat_valid_o (dmawr_beat_valid),
      .rd_beat_ready_i (dmawr_beat_ready),
      .evt_o           (evt[EvSrcPi]),
      .evt_valid_o     (evt_valid[EvSrcPi]),
      .evt_ready_i     (evt_ready[EvSrcPi])
  );

  kh_buf #(
      .Cfg (Cfg)
  ) u_buf (
      .clk_i            (unit_clk[UnitBuf]),
      .rst_ni           (rst_n),
      .clr_i            (unit_clr),
      .busy_o           (unit_busy[UnitBuf]),
      .pm_ctl_i         (pm_ctl),
      .cancel_i         (cancel),
      .wr_beat_i        (p0_beat),
      .wr_beat_valid_i  (p0_beat_valid),
      .wr_beat_ready_o (p0_beat_ready_raw),
      .fill_o           (slot_fill),
      .fill_valid_o     (slot_fill_valid),
      .fill_ready_i     (slot_fill_ready),
      .fw_hold_o        (buf_fw_hold),
      .p0_end_o         (p0_end_raw),
      .p0_end_fill_o    (p0_end_fill_raw),
      .chunk_rd_i       (chunk_rd),
      .chunk_rd_valid_i (chunk_rd_valid),
      .chunk_rd_ready_o (chunk_rd_ready_raw),
      .rd_beat_o        (p1_beat),
      .rd_beat_valid_o  (p1_beat_valid),
      .rd_beat_ready_i  (p1_beat_ready),
      .slot_req_i       (slot_req),
      .slot_req_valid_i (slot_req_valid),
      .slot_req_ready_o (slot_req_ready_raw),
      .slot_rsp_o       (slot_rsp),
      .slot_rsp_valid_o (slot_rsp_valid),
      .slot_rsp_ready_i (slot_rsp_ready),
      .bs_req_i         (bs_req),
      .bs_rsp_o         (bs_rsp_raw),
      .evt_o            (evt[EvSrcBuf]),
      .evt_valid_o      (evt_valid[EvSrcBuf]),
      .evt_ready_i      (evt_ready[EvSrcBuf]),
      .rb_req_i         (win_req[ApbWinBuf]),
      .rb_rsp_o         (win_rsp_raw[ApbWinBuf]),
      .irq_o            (win_irq[ApbWinBuf])
  );

  kh_dmawr #(
      .Cfg (Cfg)
  ) u_dmawr (
      .clk_i            (unit_clk[UnitDmawr]),
      .rst_ni           (rst_n),
      .clr_i            (unit_clr),
      .busy_o           (unit_busy[UnitDmawr]),
      .pm_ctl_i         (pm_ctl),
      .cancel_i         (cancel),
      .seg_i            (seg_wr),
      .seg_valid_i      (seg_wr_valid),
      .seg_ready_o (seg_wr_ready_raw),
      .rel_o            (rel_wr),
      .rel_valid_o      (rel_wr_valid),
      .rel_ready_i      (rel_wr_ready),
      .chunk_rd_o       (chunk_rd),
      .chunk_rd_valid_o (chunk_rd_valid),
      .chunk_rd_ready_i (chunk_rd_ready),
      .beat_i           (dmawr_beat),
      .beat_valid_i     (dmawr_beat_valid),
      .beat_ready_o (dmawr_beat_ready_raw),
      .axi_wr_req_o     (wr_client_raw[0]),
      .axi_wr_rsp_i     (wr_client_rsp[0]),
      .evt_o            (evt[EvSrcDmawr]),
      .evt_valid_o      (evt_valid[EvSrcDmawr]),
      .evt_ready_i      (evt_ready[EvSrcDmawr])
  );

  kh_media #(
      .Cfg (Cfg)
  ) u_media (
      .clk_i               (unit_clk[UnitMedia]),
      .rst_ni              (rst_n),
      .clr_i               (unit_clr),
      .busy_o              (unit_busy[UnitMedia]),
      .wake_i              (unit_wake[UnitMedia]),
      .pm_ctl_i            (pm_ctl),
      .cancel_i            (cancel),
      .media_job_i         (media_job),
      .media_job_valid_i   (media_job_valid),
      .media_job_ready_o (media_job_ready_raw),
      .media_room_o        (media_room),
      .walker_bind_i       (walker_bind),
      .walker_bind_valid_i (walker_bind_valid),
      .walker_bind_ready_o (walker_bind_ready_raw),
      .rd_chunk_o          (rd_chunk),
      .rd_chunk_valid_o    (rd_chunk_valid),
      .rd_chunk_ready_i    (rd_chunk_ready),
      .rd_chunk_room_i     (rd_chunk_room),
      .host_read_i         (host_read),
      .fill_i              (slot_fill),
      .fill_valid_i        (slot_fill_valid),
      .fill_ready_o (slot_fill_ready_raw),
      .slot_req_o          (slot_req),
      .slot_req_valid_o    (slot_req_valid),
      .slot_req_ready_i    (slot_req_ready),
      .slot_rsp_i          (slot_rsp),
      .slot_rsp_valid_i    (slot_rsp_valid),
      .slot_rsp_ready_o (slot_rsp_ready_raw),
      .mreq_tdata_o        (m_mreq_tdata_o),
      .mreq_tlast_o        (m_mreq_tlast_o),
      .mreq_tvalid_o       (m_mreq_tvalid_o),
      .mreq_tready_i       (m_mreq_tready_i),
      .msts_tdata_i        (s_msts_tdata_i),
      .msts_tlast_i        (s_msts_tlast_i),
      .msts_tvalid_i       (s_msts_tvalid_i),
      .msts_tready_o       (msts_tready_raw),
      .evt_o               (evt[EvSrcMedia]),
      .evt_valid_o         (evt_valid[EvSrcMedia]),
      .evt_ready_i         (evt_ready[EvSrcMedia]),
      .rb_req_i            (win_req[ApbWinMedia]),
      .rb_rsp_o            (win_rsp_raw[ApbWinMedia]),
      .irq_o               (win_irq[ApbWinMedia]),
      .fill_idle_o         (),
      .fill_out_o          (media_fill_out_raw)
  );

  kh_cpl #(
      .Cfg (Cfg)
  ) u_cpl (
      .clk_i           (unit_clk[UnitCpl]),
      .rst_ni          (rst_n),
      .clr_i           (unit_clr),
      .busy_o          (unit_busy[UnitCpl]),
      .pm_ctl_i        (pm_ctl),
      .cq_cfg_i        (cq_cfg),
      .cq_cfg_valid_i  (cq_cfg_valid),
      .cq_cfg_ready_o (cq_cfg_ready_raw),
      .cpl_req_i       (cpl_req),
      .cpl_req_valid_i (cpl_req_valid),
      .cpl_req_ready_o (cpl_req_ready_raw),
      .cq_room_i       (cq_room),
      .cq_rd_qid_o     (cq_rd_qid),
      .cq_rd_head_i    (cq_rd_head),
      .cq_rd_tail_i    (cq_rd_tail),
      .cq_tail_wr_o    (cq_tail_wr),
      .sqhd_qid_o      (sqhd_qid),
      .sqhd_i          (sqhd),
      .tb_now_i        (tb_now),
      .axi_wr_req_o    (wr_client_raw[1]),
      .axi_wr_rsp_i    (wr_client_rsp[1]),
      .tag_ret_o       (tag_ret),
      .tag_ret_valid_o (tag_ret_valid),
      .tag_ret_ready_i (tag_ret_ready),
      .sq_ret_o        (sq_ret),
      .sq_ret_valid_o  (sq_ret_valid),
      .sq_ret_ready_i  (sq_ret_ready),
      .cq_post_o       (cq_post),
      .cq_post_valid_o (cq_post_valid),
      .cq_post_ready_i (cq_post_ready),
      .irq_evt_o       (irq_evt),
      .irq_evt_valid_o (irq_evt_valid),
      .irq_evt_ready_i (irq_evt_ready),
      .rb_req_i        (win_req[ApbWinCpl]),
      .rb_rsp_o        (win_rsp_raw[ApbWinCpl]),
      .irq_o           (win_irq[ApbWinCpl])
  );

  kh_irq #(
      .Cfg (Cfg)
  ) u_irq (
      .clk_i              (unit_clk[UnitIrq]),
      .rst_ni             (rst_n),
      .clr_i              (unit_clr),
      .busy_o             (unit_busy[UnitIrq]),
      .timer_run_o        (irq_timer_run),
      .pending_open_o     (irq_pending_open),
      .pm_ctl_i           (pm_ctl),
      .irq_evt_i          (irq_evt),
      .irq_evt_valid_i    (irq_evt_valid),
      .irq_evt_ready_o (irq_evt_ready_raw),
      .tb_now_i           (tb_now),
      .tb_tick_i          (tb_tick),
      .msix_req_i         (msix_tbl_req),
      .msix_rsp_o         (msix_tbl_rsp_raw),
      .msix_enable_i      (msix_enable_i),
      .msix_func_mask_i   (msix_func_mask_i),
      .msix_msg_o         (msix_msg),
      .msix_valid_o       (msix_valid_o),
      .msix_ready_i       (msix_ready_i),
      .rb_req_i           (win_req[ApbWinIrq]),
      .rb_rsp_o           (win_rsp_raw[ApbWinIrq]),
      .irq_o              (win_irq[ApbWinIrq])
  );

  assign msix_addr_o = msix_msg.addr;
  assign msix_data_o = msix_msg.data;

  // The vector number serves assertions and tests, not the message port
  /* verilator lint_off UNUSEDSIGNAL */
  logic [VecW-1:0] unused_msix_vector;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_msix_vector = msix_msg.vector;

  // --------------------------------------------------------------------------
  // Ready masking: a gated unit accepts nothing in a cycle before an edge it
  // does not receive, and nothing while the logic is in reset
  // --------------------------------------------------------------------------

  logic alive_q;
  logic [NumGated-1:0] port_en;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign port_en = clk_en & {NumGated{alive_q}};


  assign sq_cfg_ready = sq_cfg_ready_raw & port_en[UnitSqarb];
  assign cq_post_ready = cq_post_ready_raw & port_en[UnitSqarb];
  assign sq_ret_ready = sq_ret_ready_raw & port_en[UnitSqarb];
  assign sqe_ready = sqe_ready_raw & {NumSqeKinds{port_en[UnitCmdctx]}};
  assign evt_ready = evt_ready_raw & {NumEvtSrc{port_en[UnitCmdctx]}};

  // Count firmware headers between kh_dmard and port 0
  assign dmard_hdr = kh_chunk_hdr_t'(dmard_beat.data[$bits(kh_chunk_hdr_t)-1:0]);
  assign p0_hdr = kh_chunk_hdr_t'(p0_beat.data[$bits(kh_chunk_hdr_t)-1:0]);
  assign fw_hdr_in = dmard_beat_valid && dmard_beat_ready && (dmard_beat.kind == BeatHdr) &&
      dmard_hdr.fw_slot;
  assign fw_hdr_out = p0_beat_valid && p0_beat_ready && (p0_beat.kind == BeatHdr) && p0_hdr.fw_slot;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fw_hdr_count_q <= '0;
    end else if (unit_clr) begin
      fw_hdr_count_q <= '0;
    end else if (fw_hdr_in != fw_hdr_out) begin
      fw_hdr_count_q <= fw_hdr_in ? fw_hdr_count_q + 1'b1 : fw_hdr_count_q - 1'b1;
    end
  end

  // Hold the events of admin tags from the cycle after a firmware header
  // leaves kh_dmard until kh_buf has the chunk's final beat in its bank and
  // has given up its check error. A transfer's done is offered at the
  // earliest in the cycle after its final beat leaves, so the hold is up
  // first. An event offered before the hold rose stays offered.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      dmard_evt_hold_q <= 1'b0;
      dmard_evt_shown_q <= 1'b0;
    end else if (unit_clr) begin
      dmard_evt_hold_q <= 1'b0;
      dmard_evt_shown_q <= 1'b0;
    end else begin
      dmard_evt_hold_q <= fw_hdr_in || (fw_hdr_count_q != '0) || buf_fw_hold;
      dmard_evt_shown_q <= evt_valid[EvSrcDmard] && !evt_ready[EvSrcDmard];
    end
  end

  assign dmard_evt_admin = 32'(evt[EvSrcDmard].tag) < Cfg.admin_tags;
  assign dmard_evt_held = dmard_evt_hold_q && dmard_evt_admin && !dmard_evt_shown_q;
  assign evt_valid[EvSrcDmard] = dmard_evt_valid && !dmard_evt_held;
  assign dmard_evt_ready = evt_ready[EvSrcDmard] && !dmard_evt_held;
  assign tag_ret_ready = tag_ret_ready_raw & port_en[UnitCmdctx];
  assign walk_job_ready = walk_job_ready_raw & port_en[UnitPtrwalk];
  assign rd_chunk_ready = rd_chunk_ready_raw & port_en[UnitPtrwalk];
  assign rel_rd_ready = rel_rd_ready_raw & port_en[UnitPtrwalk];
  assign rel_wr_ready = rel_wr_ready_raw & port_en[UnitPtrwalk];
  assign seg_rd_ready = seg_rd_ready_raw & port_en[UnitDmard];
  assign dmard_beat_ready = dmard_beat_ready_raw & port_en[UnitPi];

  // Chunk ends and fills counted by the tag fence, each in a cycle in which its unit runs
  assign pi_chunk_in = dmard_beat_valid && dmard_beat_ready && dmard_beat.last;
  assign pi_chunk_out = p0_beat_valid && p0_beat_ready && p0_beat.last;
  assign p0_end = p0_end_raw && port_en[UnitBuf];
  assign p0_end_fill = p0_end_fill_raw && port_en[UnitBuf];
  assign media_fill_out = media_fill_out_raw && port_en[UnitMedia];
  assign p1_beat_ready = p1_beat_ready_raw & port_en[UnitPi];
  assign p0_beat_ready = p0_beat_ready_raw & port_en[UnitBuf];
  assign chunk_rd_ready = chunk_rd_ready_raw & port_en[UnitBuf];
  assign slot_req_ready = slot_req_ready_raw & port_en[UnitBuf];
  assign seg_wr_ready = seg_wr_ready_raw & port_en[UnitDmawr];
  assign dmawr_beat_ready = dmawr_beat_ready_raw & port_en[UnitDmawr];
  assign media_job_ready = media_job_ready_raw & port_en[UnitMedia];
  assign walker_bind_ready = walker_bind_ready_raw & port_en[UnitMedia];
  assign slot_fill_ready = slot_fill_ready_raw & port_en[UnitMedia];
  assign slot_rsp_ready = slot_rsp_ready_raw & port_en[UnitMedia];
  assign cq_cfg_ready = cq_cfg_ready_raw & port_en[UnitCpl];
  assign cpl_req_ready = cpl_req_ready_raw & port_en[UnitCpl];
  assign irq_evt_ready = irq_evt_ready_raw & port_en[UnitIrq];

  assign s_msts_tready_o = msts_tready_raw & port_en[UnitMedia];

  // Tell kh_media that port 1 took a chunk that a walker had from it
  assign host_read = chunk_rd_valid & chunk_rd_ready & ~chunk_rd.hdr.fw_slot;

  // Host R and B toward a gated client
  localparam kh_unit_e RdClientUnit[3] = '{UnitDmard, UnitSqarb, UnitPtrwalk};
  localparam kh_unit_e WrClientUnit[2] = '{UnitDmawr, UnitCpl};

  for (genvar c = 0; c < 3; c++) begin : g_rd_client_mask
    always_comb begin
      rd_client_req[c] = rd_client_raw[c];
      rd_client_req[c].r_ready = rd_client_raw[c].r_ready & port_en[RdClientUnit[c]];
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_wr_client_mask
    always_comb begin
      wr_client_req[c] = wr_client_raw[c];
      wr_client_req[c].b_ready = wr_client_raw[c].b_ready & port_en[WrClientUnit[c]];
    end
  end

  // Firmware windows of gated units
  localparam kh_unit_e WinUnit[7:1] = '{
      UnitCmdctx, UnitIrq, UnitCpl, UnitMedia, UnitBuf, UnitSqarb, UnitCmdctx};

  for (genvar w = 1; w < 8; w++) begin : g_win_mask
    if (w == int'(ApbWinPm)) begin : g_pm
      assign win_rsp[w] = win_rsp_raw[w];
    end else begin : g_gated
      always_comb begin
        win_rsp[w] = win_rsp_raw[w];
        win_rsp[w].ready = win_rsp_raw[w].ready & port_en[WinUnit[w]];
      end
    end
  end

  always_comb begin
    msix_tbl_rsp = msix_tbl_rsp_raw;
    msix_tbl_rsp.ready = msix_tbl_rsp_raw.ready & port_en[UnitIrq];
  end

  always_comb begin
    bs_rsp = bs_rsp_raw;
    bs_rsp.aw_ready = bs_rsp_raw.aw_ready & port_en[UnitBuf];
    bs_rsp.w_ready = bs_rsp_raw.w_ready & port_en[UnitBuf];
    bs_rsp.ar_ready = bs_rsp_raw.ar_ready & port_en[UnitBuf];
  end

  // --------------------------------------------------------------------------
  // Wake: a unit's clock is requested while a neighbour offers it a transfer
  // --------------------------------------------------------------------------

  // Delay the CQ head doorbell wake by one cycle
  logic cq_db_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cq_db_q <= 1'b0;
    end else begin
      cq_db_q <= cq_db;
    end
  end

  // A CQ head doorbell wakes kh_sqarb only while one of its SQs sleeps on CQ room
  // The wake is repeated in the cycle after decode, so the clock is on when
  // kh_regs reports the head write two cycles after decode. An SQ that goes to
  // sleep in the decode cycle is seen only by the second wake, and the busy
  // grant clocks the unit up to that cycle.
  assign unit_wake[UnitSqarb] = sq_db | ((cq_db | cq_db_q) & sq_cq_wait) | sq_cfg_valid |
      cq_post_valid | sq_ret_valid | win_req[ApbWinSqarb].valid | sq_ready_wake;
  assign unit_wake[UnitCmdctx] = (|sqe_valid) | (|evt_valid) | tag_ret_valid |
      win_req[ApbWinCmdctx].valid;
  assign unit_wake[UnitPtrwalk] = walk_job_valid | rd_chunk_valid | rel_rd_valid | rel_wr_valid;
  assign unit_wake[UnitDmard] = seg_rd_valid;
  assign unit_wake[UnitDmawr] = seg_wr_valid | dmawr_beat_valid;
  assign unit_wake[UnitBuf] = p0_beat_valid | chunk_rd_valid | slot_req_valid | bs_req.aw_valid |
      bs_req.w_valid | bs_req.ar_valid | win_req[ApbWinBuf].valid;
  assign unit_wake[UnitPi] = dmard_beat_valid | p1_beat_valid;
  // kh_media reads the cancel bits with a scan of 4 of its 32 contexts per cycle,
  // so the cancel wake is held for one full scan after it falls
  localparam int unsigned MediaScanCycles = 8;
  localparam int unsigned MediaScanW = $clog2(MediaScanCycles + 1);
  logic [MediaScanW-1:0] media_scan_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      media_scan_q <= '0;
    end else if (media_cancel) begin
      media_scan_q <= MediaScanW'(MediaScanCycles);
    end else if (media_scan_q != '0) begin
      media_scan_q <= media_scan_q - 1'b1;
    end
  end

  assign unit_wake[UnitMedia] = media_job_valid | walker_bind_valid | slot_fill_valid |
      slot_rsp_valid | s_msts_tvalid_i | win_req[ApbWinMedia].valid | media_cancel |
      (media_scan_q != '0) | host_read;
  assign unit_wake[UnitCpl] = cq_db | cq_cfg_valid | cpl_req_valid | win_req[ApbWinCpl].valid;
  // The function mask and MSI-X enable are levels, not transfers, so kh_irq is
  // also woken while they let a pending bit of an unmasked vector through
  assign unit_wake[UnitIrq] = irq_evt_valid | (tb_tick & irq_timer_run) | msix_tbl_req.valid |
      win_req[ApbWinIrq].valid | (irq_pending_open & msix_enable_i & ~msix_func_mask_i);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A gated unit keeps its clock while it offers a transfer
  for (genvar u = 0; u < NumGated; u++) begin : g_busy_asrt
    assert property (@(posedge clk_i) disable iff (!rst_n) unit_busy[u] |-> clk_en[u] || dft_test_en_i)
    else $error("unit %0d busy with its clock off", u);
  end

  // kh_sqarb takes a CQ head write report that a sleeping SQ waits for, and
  // each posting in the two cycles of its delay, with its clock on
  logic [1:0] cq_post_delay_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cq_post_delay_q <= '0;
    end else if (unit_clr) begin
      cq_post_delay_q <= '0;
    end else begin
      cq_post_delay_q <= {cq_post_delay_q[0], cq_post_valid && cq_post_ready};
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_n)
    (cq_head_wr.valid && sq_cq_wait) || (|cq_post_delay_q) |-> clk_en[UnitSqarb] || dft_test_en_i)
  else $error("CQ room event for kh_sqarb with its clock off");

  // Fetch that runs again after a stop sees every non-empty SQ
  // kh_sqarb reports an SQ that its ready set misses only while fetch runs, so
  // its clock must follow in the next cycle for the SQ to be fetched at all.
  assert property (@(posedge clk_i) disable iff (!rst_n)
    sq_ready_wake |=> clk_en[UnitSqarb] || dft_test_en_i)
  else $error("non-empty SQ hidden from kh_sqarb with its clock off");

  // kh_media sends an allocation for a Read without a walker only when kh_buf
  // can grant it at once, so it never waits for the host or the back end
  localparam int unsigned OpenAllocWait = 32;

  assert property (@(posedge clk_i) disable iff (!rst_n || unit_clr)
    slot_req_valid && slot_req_ready && (slot_req.op == SlotAllocRead) && !slot_req.has_walker |->
    ##[1:OpenAllocWait] slot_rsp_valid)
  else $error("allocation without a walker waited in kh_buf");

  // kh_media counts every chunk that it delivers until port 1 takes it, so its
  // clock must be on for every such chunk read
  assert property (@(posedge clk_i) disable iff (!rst_n) host_read |-> clk_en[UnitMedia] || dft_test_en_i)
  else $error("chunk read by port 1 with the clock of kh_media off");

  // Outside a drain, a walker gains room for a ready chunk only by taking one that
  // kh_media has delivered and port 1 has not read, so kh_media counts it and is
  // clocked. The clear at the end of a drain empties the walkers with kh_media gated.
  for (genvar w = 0; w < (1 << WalkerW); w++) begin : g_room_asrt
    assert property (@(posedge clk_i) disable iff (!rst_n || pm_ctl.drain)
      $rose(rd_chunk_room[w]) |-> clk_en[UnitMedia] || dft_test_en_i)
    else $error("walker %0d gained chunk room with the clock of kh_media off", w);
  end
  // kh_cmdctx runs in every cycle in which the tag fence counts a chunk end or a fill. A drain may
  // miss some, and the clear that follows zeroes the counts.
  assert property (@(posedge clk_i) disable iff (!rst_n || pm_ctl.drain)
    pi_chunk_in || pi_chunk_out || p0_end || media_fill_out |-> clk_en[UnitCmdctx] || dft_test_en_i)
  else $error("tag fence event with the clock of kh_cmdctx off");

  // Firmware headers in kh_pi fit the count
  assert property (@(posedge clk_i) disable iff (!rst_n) fw_hdr_in && !fw_hdr_out |-> ~&fw_hdr_count_q);
  assert property (@(posedge clk_i) disable iff (!rst_n) fw_hdr_out |-> fw_hdr_in || fw_hdr_count_q != '0);
`endif

endmodule

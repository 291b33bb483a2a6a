// Controller registers, doorbells and firmware window

module kh_regs
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type bar_req_t = kh_pkg::bar_req_t,
    parameter type bar_rsp_t = kh_pkg::bar_rsp_t,
    parameter type apb_req_t = kh_pkg::apb_req_t,
    parameter type apb_rsp_t = kh_pkg::apb_rsp_t,
    parameter type rb_req_t = kh_pkg::kh_rb_req_t,
    parameter type rb_rsp_t = kh_pkg::kh_rb_rsp_t,
    parameter type msix_req_t = kh_pkg::kh_msix_req_t,
    parameter type msix_rsp_t = kh_pkg::kh_msix_rsp_t,
    parameter type qcfg_t = kh_pkg::kh_qcfg_t,
    parameter type ptr_wr_t = kh_pkg::kh_ptr_wr_t,
    parameter type pm_ctl_t = kh_pkg::kh_pm_ctl_t
) (
    input logic    clk_i,
    input logic    rst_ni,
    input pm_ctl_t pm_ctl_i,
    input logic    clr_i,

    // Host and firmware buses
    input  bar_req_t        bar_req_i,
    output bar_rsp_t        bar_rsp_o,
    input  apb_req_t        apb_req_i,
    output apb_rsp_t        apb_rsp_o,
    output logic            fw_irq_o,
    output rb_req_t   [7:1] win_req_o,
    input  rb_rsp_t   [7:1] win_rsp_i,
    input  logic      [7:1] win_irq_i,
    output msix_req_t       msix_req_o,
    input  msix_rsp_t       msix_rsp_i,

    // Pointer file
    output logic    [Cfg.num_queues-1:0] sq_nonempty_o,
    input  logic    [          QidW-1:0] sq_rd_qid_i,
    output logic    [         QptrW-1:0] sq_rd_tail_o,
    output logic    [         QptrW-1:0] sq_rd_head_o,
    input  ptr_wr_t                      sq_head_wr_i,
    output logic    [Cfg.num_queues-1:0] cq_room_o,
    input  logic    [          QidW-1:0] cq_free_qid_i,
    output logic    [         QptrW-1:0] cq_free_o,
    input  logic    [          QidW-1:0] cq_rd_qid_i,
    output logic    [         QptrW-1:0] cq_rd_head_o,
    output logic    [         QptrW-1:0] cq_rd_tail_o,
    input  ptr_wr_t                      cq_tail_wr_i,
    input  logic    [          QidW-1:0] sqhd_qid_i,
    output logic    [         QptrW-1:0] sqhd_o,
    output ptr_wr_t                      cq_head_wr_o,
    output logic                         sq_db_o,
    output logic                         cq_db_o,
    output logic                         fetch_en_o,

    // Queue configuration
    output qcfg_t sq_cfg_o,
    output logic  sq_cfg_valid_o,
    input  logic  sq_cfg_ready_i,
    output qcfg_t cq_cfg_o,
    output logic  cq_cfg_valid_o,
    input  logic  cq_cfg_ready_i,

    // Controller reset
    output logic drain_req_o,
    input  logic drain_done_i
);

  // BAR beats
  logic                 wr_valid;
  logic  [BarAddrW-1:0] wr_addr;
  logic  [        63:0] wr_data;
  logic  [         7:0] wr_strb;
  logic                 db_valid;
  logic  [    QidW-1:0] db_qid;
  logic  [BarAddrW-1:0] rd_addr;
  logic  [        63:0] rd_data;

  // Controller and firmware
  logic                 ack_accept;
  logic                 ack_refuse;
  logic                 shn_done;
  logic                 qop_valid;
  logic  [         2:0] qop_cmd;
  qcfg_t                qop_cfg;
  logic                 qop_busy;
  logic                 qop_err;
  logic  [         2:0] qop_reason;
  logic                 en_evt;
  logic                 shn_evt;
  logic  [        31:0] cc;
  logic  [         3:0] csts;
  logic  [         2:0] ctrl_state;
  logic  [         3:0] check;
  logic                 sq_cfg_apply;
  logic                 cq_cfg_apply;

  // Doorbell events
  logic                 evt_valid;
  logic  [    QidW-1:0] evt_qid;
  logic  [         1:0] evt_sq_kind;
  logic  [         1:0] evt_cq_kind;
  logic  [   QptrW-1:0] evt_sq_value;
  logic  [   QptrW-1:0] evt_cq_value;

  // Pointer readback
  logic  [    QidW-1:0] fw_qid;
  logic  [   QptrW-1:0] fw_sq_tail;
  logic  [   QptrW-1:0] fw_sq_head;
  logic  [   QptrW-1:0] fw_cq_head;
  logic  [   QptrW-1:0] fw_cq_tail;
  logic  [   QptrW-1:0] fw_sq_size;
  logic  [   QptrW-1:0] fw_cq_size;
  logic                 fw_sq_en;
  logic                 fw_cq_en;

  kh_regs_bar #(
      .Cfg       (Cfg),
      .bar_req_t (bar_req_t),
      .bar_rsp_t (bar_rsp_t),
      .msix_req_t(msix_req_t),
      .msix_rsp_t(msix_rsp_t)
  ) u_bar (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (clr_i),
      .clr_flr_i (pm_ctl_i.flr),
      .bar_req_i (bar_req_i),
      .bar_rsp_o (bar_rsp_o),
      .wr_valid_o(wr_valid),
      .wr_addr_o (wr_addr),
      .wr_data_o (wr_data),
      .wr_strb_o (wr_strb),
      .db_valid_o(db_valid),
      .db_qid_o  (db_qid),
      .rd_addr_o (rd_addr),
      .rd_data_i (rd_data),
      .msix_req_o(msix_req_o),
      .msix_rsp_i(msix_rsp_i)
  );

  kh_regs_ctrl #(
      .Cfg     (Cfg),
      .qcfg_t  (qcfg_t),
      .pm_ctl_t(pm_ctl_t)
  ) u_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (clr_i),
      .pm_ctl_i      (pm_ctl_i),
      .wr_valid_i    (wr_valid),
      .wr_addr_i     (wr_addr),
      .wr_data_i     (wr_data),
      .wr_strb_i     (wr_strb),
      .rd_addr_i     (rd_addr),
      .rd_data_o     (rd_data),
      .ack_accept_i  (ack_accept),
      .ack_refuse_i  (ack_refuse),
      .shn_done_i    (shn_done),
      .qop_valid_i   (qop_valid),
      .qop_cmd_i     (qop_cmd),
      .qop_cfg_i     (qop_cfg),
      .qop_busy_o    (qop_busy),
      .qop_err_o     (qop_err),
      .qop_reason_o  (qop_reason),
      .en_evt_o      (en_evt),
      .shn_evt_o     (shn_evt),
      .cc_o          (cc),
      .csts_o        (csts),
      .ctrl_state_o  (ctrl_state),
      .check_o       (check),
      .sq_cfg_o      (sq_cfg_o),
      .sq_cfg_valid_o(sq_cfg_valid_o),
      .sq_cfg_ready_i(sq_cfg_ready_i),
      .sq_cfg_apply_o(sq_cfg_apply),
      .cq_cfg_o      (cq_cfg_o),
      .cq_cfg_valid_o(cq_cfg_valid_o),
      .cq_cfg_ready_i(cq_cfg_ready_i),
      .cq_cfg_apply_o(cq_cfg_apply),
      .fetch_en_o    (fetch_en_o),
      .drain_req_o   (drain_req_o),
      .drain_done_i  (drain_done_i)
  );

  kh_regs_ptr #(
      .Cfg     (Cfg),
      .qcfg_t  (qcfg_t),
      .ptr_wr_t(ptr_wr_t)
  ) u_ptr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (clr_i),
      .db_valid_i    (db_valid),
      .db_qid_i      (db_qid),
      .db_wdata_i    (wr_data),
      .db_wstrb_i    (wr_strb),
      .sq_db_o       (sq_db_o),
      .cq_db_o       (cq_db_o),
      .evt_valid_o   (evt_valid),
      .evt_qid_o     (evt_qid),
      .evt_sq_kind_o (evt_sq_kind),
      .evt_cq_kind_o (evt_cq_kind),
      .evt_sq_value_o(evt_sq_value),
      .evt_cq_value_o(evt_cq_value),
      .sq_cfg_apply_i(sq_cfg_apply),
      .sq_cfg_i      (sq_cfg_o),
      .cq_cfg_apply_i(cq_cfg_apply),
      .cq_cfg_i      (cq_cfg_o),
      .sq_nonempty_o (sq_nonempty_o),
      .sq_rd_qid_i   (sq_rd_qid_i),
      .sq_rd_tail_o  (sq_rd_tail_o),
      .sq_rd_head_o  (sq_rd_head_o),
      .sq_head_wr_i  (sq_head_wr_i),
      .cq_room_o     (cq_room_o),
      .cq_free_qid_i (cq_free_qid_i),
      .cq_free_o     (cq_free_o),
      .cq_rd_qid_i   (cq_rd_qid_i),
      .cq_rd_head_o  (cq_rd_head_o),
      .cq_rd_tail_o  (cq_rd_tail_o),
      .cq_tail_wr_i  (cq_tail_wr_i),
      .sqhd_qid_i    (sqhd_qid_i),
      .sqhd_o        (sqhd_o),
      .fw_qid_i      (fw_qid),
      .fw_sq_tail_o  (fw_sq_tail),
      .fw_sq_head_o  (fw_sq_head),
      .fw_cq_head_o  (fw_cq_head),
      .fw_cq_tail_o  (fw_cq_tail),
      .fw_sq_size_o  (fw_sq_size),
      .fw_cq_size_o  (fw_cq_size),
      .fw_sq_en_o    (fw_sq_en),
      .fw_cq_en_o    (fw_cq_en)
  );

  kh_regs_fw #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .rb_req_t (rb_req_t),
      .rb_rsp_t (rb_rsp_t),
      .qcfg_t   (qcfg_t)
  ) u_fw (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (clr_i),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .fw_irq_o      (fw_irq_o),
      .win_req_o     (win_req_o),
      .win_rsp_i     (win_rsp_i),
      .win_irq_i     (win_irq_i),
      .ack_accept_o  (ack_accept),
      .ack_refuse_o  (ack_refuse),
      .shn_done_o    (shn_done),
      .qop_valid_o   (qop_valid),
      .qop_cmd_o     (qop_cmd),
      .qop_cfg_o     (qop_cfg),
      .qop_busy_i    (qop_busy),
      .qop_err_i     (qop_err),
      .qop_reason_i  (qop_reason),
      .en_evt_i      (en_evt),
      .shn_evt_i     (shn_evt),
      .cc_i          (cc),
      .csts_i        (csts),
      .ctrl_state_i  (ctrl_state),
      .check_i       (check),
      .evt_valid_i   (evt_valid),
      .evt_qid_i     (evt_qid),
      .evt_sq_kind_i (evt_sq_kind),
      .evt_cq_kind_i (evt_cq_kind),
      .evt_sq_value_i(evt_sq_value),
      .evt_cq_value_i(evt_cq_value),
      .fw_qid_o      (fw_qid),
      .fw_sq_tail_i  (fw_sq_tail),
      .fw_sq_head_i  (fw_sq_head),
      .fw_cq_head_i  (fw_cq_head),
      .fw_cq_tail_i  (fw_cq_tail),
      .fw_sq_size_i  (fw_sq_size),
      .fw_cq_size_i  (fw_cq_size),
      .fw_sq_en_i    (fw_sq_en),
      .fw_cq_en_i    (fw_cq_en)
  );

  // Report CQ head doorbells to kh_sqarb two cycles after decode
  // A head write that passes its checks has then reached the register files, so
  // a free count named in that cycle sees it. A refused doorbell is reported
  // too, which only makes a sleeping SQ look at its credit once more.
  logic [1:0] cq_head_valid_q;
  logic [1:0][QidW-1:0] cq_head_qid_q;
  logic [1:0][QptrW-1:0] cq_head_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_head_valid_q <= '0;
    end else begin
      cq_head_valid_q <= {cq_head_valid_q[0], cq_db_o} & ~{2{clr_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (cq_db_o) begin
      cq_head_qid_q[0] <= db_qid;
      cq_head_ptr_q[0] <= QptrW'(wr_data[47:32]);
    end
    if (cq_head_valid_q[0]) begin
      cq_head_qid_q[1] <= cq_head_qid_q[0];
      cq_head_ptr_q[1] <= cq_head_ptr_q[0];
    end
  end

  assign cq_head_wr_o = '{
          valid: cq_head_valid_q[1],
          qid: cq_head_qid_q[1],
          ptr: cq_head_ptr_q[1]
      };

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Queue configs are taken only while offered
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_cfg_apply |-> sq_cfg_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_cfg_apply |-> cq_cfg_valid_o);

  // Doorbell wake pulses come only with a doorbell beat
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_db_o || cq_db_o |-> db_valid);
`endif

endmodule

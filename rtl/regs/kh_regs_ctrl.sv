// Controller registers and enable sequencing

module kh_regs_ctrl
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type qcfg_t = kh_pkg::kh_qcfg_t,
    parameter type pm_ctl_t = kh_pkg::kh_pm_ctl_t
) (
    input logic    clk_i,
    input logic    rst_ni,
    input logic    clr_i,
    input pm_ctl_t pm_ctl_i,

    // BAR register beats
    input  logic                wr_valid_i,
    input  logic [BarAddrW-1:0] wr_addr_i,
    input  logic [        63:0] wr_data_i,
    input  logic [         7:0] wr_strb_i,
    input  logic [BarAddrW-1:0] rd_addr_i,
    output logic [        63:0] rd_data_o,

    // Firmware controls and status
    input  logic         ack_accept_i,
    input  logic         ack_refuse_i,
    input  logic         shn_done_i,
    input  logic         qop_valid_i,
    input  logic  [ 2:0] qop_cmd_i,
    input  qcfg_t        qop_cfg_i,
    output logic         qop_busy_o,
    output logic         qop_err_o,
    output logic  [ 2:0] qop_reason_o,
    output logic         en_evt_o,
    output logic         shn_evt_o,
    output logic  [31:0] cc_o,
    output logic  [ 3:0] csts_o,
    output logic  [ 2:0] ctrl_state_o,
    output logic  [ 3:0] check_o,

    // Queue configuration
    output qcfg_t sq_cfg_o,
    output logic  sq_cfg_valid_o,
    input  logic  sq_cfg_ready_i,
    output logic  sq_cfg_apply_o,
    output qcfg_t cq_cfg_o,
    output logic  cq_cfg_valid_o,
    input  logic  cq_cfg_ready_i,
    output logic  cq_cfg_apply_o,

    // Run control
    output logic fetch_en_o,
    output logic drain_req_o,
    input  logic drain_done_i
);

  localparam int unsigned NumQ = Cfg.num_queues;

  // Register offsets inside BAR0
  localparam logic [BarAddrW-1:0] OffCap = 16'h0000;
  localparam logic [BarAddrW-1:0] OffVs = 16'h0008;
  localparam logic [BarAddrW-1:0] OffCc = 16'h0010;
  localparam logic [BarAddrW-1:0] OffCsts = 16'h0018;
  localparam logic [BarAddrW-1:0] OffAqa = 16'h0020;
  localparam logic [BarAddrW-1:0] OffAsq = 16'h0028;
  localparam logic [BarAddrW-1:0] OffAcq = 16'h0030;

  // CAP: MQES FFFFh, CQR, WRR with urgent, TO 20 (10 s), NVM command set
  localparam logic [63:0] CapValue = 64'h0000_0020_1403_ffff;
  localparam logic [31:0] VsValue = 32'h0001_0400;

  // Writable CC fields: EN, CSS, MPS, AMS, SHN, IOSQES, IOCQES
  localparam logic [31:0] CcMask = 32'h00ff_fff1;
  localparam logic [31:0] AqaMask = 32'h0fff_0fff;

  // Queue operations
  localparam logic [2:0] QopCreateSq = 3'd1;
  localparam logic [2:0] QopDeleteSq = 3'd2;
  localparam logic [2:0] QopCreateCq = 3'd3;
  localparam logic [2:0] QopDeleteCq = 3'd4;

  // Why a queue operation was refused, as QOP_STATUS shows it
  typedef enum logic [2:0] {
    QopOk = 3'd0,
    QopBusy = 3'd1,
    QopBadId = 3'd2,
    QopNoCq = 3'd3,
    QopBadVector = 3'd4,
    QopBound = 3'd5
  } qop_reason_e;

  typedef enum logic [2:0] {
    CtrlOff = 3'd0,
    CtrlWaitAck = 3'd1,
    CtrlAdmin = 3'd2,
    CtrlReady = 3'd3,
    CtrlFailed = 3'd4,
    CtrlDrain = 3'd5
  } ctrl_state_e;

  typedef struct packed {
    logic [7:0] rsvd1;
    logic [3:0] iocqes;
    logic [3:0] iosqes;
    logic [1:0] shn;
    logic [2:0] ams;
    logic [3:0] mps;
    logic [2:0] css;
    logic [2:0] rsvd0;
    logic en;
  } cc_t;

  ctrl_state_e state_q;
  ctrl_state_e state_d;
  cc_t cc_q;
  cc_t cc_new;
  logic [31:0] aqa_q;
  logic [63:12] asq_q;
  logic [63:12] acq_q;
  logic rdy_q;
  logic cfs_q;
  logic [1:0] shst_q;
  logic [3:0] check_q;
  logic admin_sent_q;
  logic qop_err_q;
  logic flr_clr;

  // Beat decode
  logic cc_wr;
  logic aqa_wr;
  logic asq_lo_wr;
  logic asq_hi_wr;
  logic acq_lo_wr;
  logic acq_hi_wr;
  logic [31:0] asq_lo_new;
  logic [31:0] acq_lo_new;
  cc_t cc_use;
  logic unused_bits;
  logic en_rise;
  logic en_fall;
  logic shn_start;
  logic enter_wait;
  logic [3:0] check_now;

  // Queue configuration channels
  qcfg_t sq_cfg_q;
  qcfg_t cq_cfg_q;
  logic sq_valid_q;
  logic cq_valid_q;
  logic cfg_idle;
  logic admin_load;
  logic qop_ok;
  logic qop_sq;
  logic qop_cq;
  logic qop_create_sq;
  logic qop_create_cq;
  logic qop_delete_cq;
  logic qop_bound;
  qop_reason_e qop_reason;
  qop_reason_e qop_reason_q;

  // Queues created by firmware, and the CQ of each SQ
  logic [NumQ-1:0] sq_live_q;
  logic [NumQ-1:0] cq_live_q;
  logic [NumQ-1:0][QidW-1:0] sq_cq_q;

  assign flr_clr = clr_i & pm_ctl_i.flr;

  // Only the FLR flag matters here, and the low bits of a base are zero
  assign unused_bits = ^{pm_ctl_i, asq_lo_new[11:0], acq_lo_new[11:0], cc_use};

  // Merge strobed bytes of a 32-bit register
  function automatic logic [31:0] merge32(input logic [31:0] old_value, input logic [31:0] data,
                                          input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Register writes
  // --------------------------------------------------------------------------

  assign cc_wr = wr_valid_i & (wr_addr_i == OffCc) & (|wr_strb_i[7:4]);
  assign aqa_wr = wr_valid_i & (wr_addr_i == OffAqa) & (|wr_strb_i[7:4]);
  assign asq_lo_wr = wr_valid_i & (wr_addr_i == OffAsq) & (|wr_strb_i[3:0]);
  assign asq_hi_wr = wr_valid_i & (wr_addr_i == OffAsq) & (|wr_strb_i[7:4]);
  assign acq_lo_wr = wr_valid_i & (wr_addr_i == OffAcq) & (|wr_strb_i[3:0]);
  assign acq_hi_wr = wr_valid_i & (wr_addr_i == OffAcq) & (|wr_strb_i[7:4]);

  assign cc_new = cc_t'(merge32(cc_q, wr_data_i[63:32], wr_strb_i[7:4]) & CcMask);
  assign en_rise = cc_wr & cc_new.en & ~cc_q.en;
  assign en_fall = cc_wr & ~cc_new.en & cc_q.en;
  assign shn_start = cc_wr & (cc_new.shn != 2'b00) & (shst_q == 2'b00);

  assign asq_lo_new = merge32({asq_q[31:12], 12'h000}, wr_data_i[31:0], wr_strb_i[3:0]);
  assign acq_lo_new = merge32({acq_q[31:12], 12'h000}, wr_data_i[31:0], wr_strb_i[3:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cc_q  <= '0;
      aqa_q <= '0;
      asq_q <= '0;
      acq_q <= '0;
    end else if (flr_clr) begin
      cc_q  <= '0;
      aqa_q <= '0;
      asq_q <= '0;
      acq_q <= '0;
    end else begin
      if (cc_wr) begin
        cc_q <= cc_new;
      end
      if (aqa_wr) begin
        aqa_q <= merge32(aqa_q, wr_data_i[63:32], wr_strb_i[7:4]) & AqaMask;
      end
      if (asq_lo_wr) begin
        asq_q[31:12] <= asq_lo_new[31:12];
      end
      if (asq_hi_wr) begin
        asq_q[63:32] <= merge32(asq_q[63:32], wr_data_i[63:32], wr_strb_i[7:4]);
      end
      if (acq_lo_wr) begin
        acq_q[31:12] <= acq_lo_new[31:12];
      end
      if (acq_hi_wr) begin
        acq_q[63:32] <= merge32(acq_q[63:32], wr_data_i[63:32], wr_strb_i[7:4]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Enable, shutdown and reset sequencing
  // --------------------------------------------------------------------------

  // Check the configuration at enable
  // Bit 0 CSS not NVM, bit 1 MPS not 4 KiB, bit 2 AMS not RR or WRR, bit 3 an
  // admin queue size of one entry.
  assign cc_use = cc_wr ? cc_new : cc_q;

  always_comb begin
    check_now[0] = (cc_use.css != 3'd0);
    check_now[1] = (cc_use.mps != 4'd0);
    check_now[2] = (cc_use.ams > 3'd1);
    check_now[3] = (aqa_q[11:0] == 12'd0) | (aqa_q[27:16] == 12'd0);
  end

  always_comb begin
    state_d = state_q;
    enter_wait = 1'b0;
    unique case (state_q)
      CtrlOff: begin
        if (en_rise) begin
          state_d = CtrlWaitAck;
          enter_wait = 1'b1;
        end
      end
      CtrlWaitAck: begin
        if (en_fall) begin
          state_d = CtrlDrain;
        end else if (ack_refuse_i || (ack_accept_i && check_q != '0)) begin
          state_d = CtrlFailed;
        end else if (ack_accept_i) begin
          state_d = CtrlAdmin;
        end
      end
      CtrlAdmin: begin
        if (en_fall) begin
          state_d = CtrlDrain;
        end else if (admin_sent_q && !sq_valid_q && !cq_valid_q) begin
          state_d = CtrlReady;
        end
      end
      CtrlReady, CtrlFailed: begin
        if (en_fall) begin
          state_d = CtrlDrain;
        end
      end
      CtrlDrain: begin
        // An enable written during the drain is served once the drain is done
        if (drain_done_i) begin
          state_d = cc_use.en ? CtrlWaitAck : CtrlOff;
          enter_wait = cc_use.en;
        end
      end
      default: state_d = CtrlOff;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CtrlOff;
      rdy_q <= 1'b0;
      cfs_q <= 1'b0;
      shst_q <= 2'b00;
      check_q <= '0;
      admin_sent_q <= 1'b0;
    end else if (flr_clr) begin
      state_q <= CtrlOff;
      rdy_q <= 1'b0;
      cfs_q <= 1'b0;
      shst_q <= 2'b00;
      check_q <= '0;
      admin_sent_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (enter_wait) begin
        check_q <= check_now;
      end

      // Ready after both admin configs were taken, cleared at the drain end
      if (state_q == CtrlAdmin && state_d == CtrlReady) begin
        rdy_q <= 1'b1;
      end else if (state_q == CtrlDrain && drain_done_i) begin
        rdy_q <= 1'b0;
      end

      if (state_q == CtrlWaitAck && state_d == CtrlFailed) begin
        cfs_q <= 1'b1;
      end else if (state_q == CtrlDrain && drain_done_i) begin
        cfs_q <= 1'b0;
      end

      if (state_q == CtrlDrain && drain_done_i) begin
        shst_q <= 2'b00;
      end else if (shn_start) begin
        shst_q <= 2'b01;
      end else if (shn_done_i && shst_q == 2'b01) begin
        shst_q <= 2'b10;
      end

      if (admin_load) begin
        admin_sent_q <= 1'b1;
      end else if (clr_i || state_q != CtrlAdmin) begin
        admin_sent_q <= 1'b0;
      end
    end
  end

  assign en_evt_o = enter_wait & ~flr_clr;
  assign shn_evt_o = shn_start & ~flr_clr;
  assign drain_req_o = (state_q == CtrlDrain);
  assign fetch_en_o = rdy_q & (shst_q == 2'b00);

  // --------------------------------------------------------------------------
  // Queue configuration
  // --------------------------------------------------------------------------

  assign cfg_idle = ~sq_valid_q & ~cq_valid_q;
  assign admin_load = (state_q == CtrlAdmin) & ~admin_sent_q & cfg_idle & ~clr_i & ~en_fall;

  // Check a firmware queue operation
  // Queue 0 belongs to the admin pair and follows CC.EN, so it is refused here.
  assign qop_sq = (qop_cmd_i == QopCreateSq) | (qop_cmd_i == QopDeleteSq);
  assign qop_cq = (qop_cmd_i == QopCreateCq) | (qop_cmd_i == QopDeleteCq);
  assign qop_create_sq = (qop_cmd_i == QopCreateSq);
  assign qop_create_cq = (qop_cmd_i == QopCreateCq);
  assign qop_delete_cq = (qop_cmd_i == QopDeleteCq);

  // Find an SQ still bound to the CQ named by the operation
  always_comb begin
    qop_bound = 1'b0;
    for (int q = 0; q < NumQ; q++) begin
      qop_bound = qop_bound | (sq_live_q[q] & (sq_cq_q[q] == qop_cfg_i.qid));
    end
  end

  // Give the first reason that applies
  always_comb begin
    qop_reason = QopOk;
    if (!cfg_idle || state_q == CtrlAdmin || clr_i) begin
      qop_reason = QopBusy;
    end else if (!(qop_sq || qop_cq) || qop_cfg_i.qid == '0 || 32'(qop_cfg_i.qid) >= NumQ ||
                 (qop_create_sq && (qop_cfg_i.cqid == '0 || 32'(qop_cfg_i.cqid) >= NumQ))) begin
      qop_reason = QopBadId;
    end else if (qop_create_sq && !cq_live_q[qop_cfg_i.cqid]) begin
      qop_reason = QopNoCq;
    end else if (qop_create_cq && 32'(qop_cfg_i.vector) >= Cfg.vectors) begin
      qop_reason = QopBadVector;
    end else if (qop_delete_cq && qop_bound) begin
      qop_reason = QopBound;
    end
  end

  assign qop_ok = (qop_reason == QopOk);

  // Track the queues that firmware has created
  // Every clear removes the I/O queues. The admin pair is not tracked, because
  // no operation may name queue 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_live_q <= '0;
      cq_live_q <= '0;
    end else if (clr_i) begin
      sq_live_q <= '0;
      cq_live_q <= '0;
    end else if (qop_valid_i && qop_ok) begin
      unique case (qop_cmd_i)
        QopCreateSq: sq_live_q[qop_cfg_i.qid] <= 1'b1;
        QopDeleteSq: sq_live_q[qop_cfg_i.qid] <= 1'b0;
        QopCreateCq: cq_live_q[qop_cfg_i.qid] <= 1'b1;
        QopDeleteCq: cq_live_q[qop_cfg_i.qid] <= 1'b0;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (qop_valid_i && qop_ok && qop_create_sq) begin
      sq_cq_q[qop_cfg_i.qid] <= qop_cfg_i.cqid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_valid_q   <= 1'b0;
      cq_valid_q   <= 1'b0;
      qop_err_q    <= 1'b0;
      qop_reason_q <= QopOk;
    end else if (clr_i) begin
      sq_valid_q   <= 1'b0;
      cq_valid_q   <= 1'b0;
      qop_err_q    <= 1'b0;
      qop_reason_q <= QopOk;
    end else begin
      if (admin_load || (qop_valid_i && qop_ok && qop_sq)) begin
        sq_valid_q <= 1'b1;
      end else if (sq_cfg_ready_i) begin
        sq_valid_q <= 1'b0;
      end
      if (admin_load || (qop_valid_i && qop_ok && qop_cq)) begin
        cq_valid_q <= 1'b1;
      end else if (cq_cfg_ready_i) begin
        cq_valid_q <= 1'b0;
      end
      if (qop_valid_i) begin
        qop_err_q    <= ~qop_ok;
        qop_reason_q <= qop_reason;
      end
    end
  end

  // Build the configs
  always_ff @(posedge clk_i) begin
    if (admin_load) begin
      sq_cfg_q <= '{
          create: 1'b1,
          qid: '0,
          base_pfn: asq_q,
          qsize: QptrW'(aqa_q[11:0]),
          cqid: '0,
          vector: '0,
          ien: 1'b0,
          prio: 2'd0
      };
      cq_cfg_q <= '{
          create: 1'b1,
          qid: '0,
          base_pfn: acq_q,
          qsize: QptrW'(aqa_q[27:16]),
          cqid: '0,
          vector: '0,
          ien: 1'b1,
          prio: 2'd0
      };
    end else if (qop_valid_i && qop_ok) begin
      if (qop_sq) begin
        sq_cfg_q <= qop_cfg_i;
        sq_cfg_q.create <= (qop_cmd_i == QopCreateSq);
      end
      if (qop_cq) begin
        cq_cfg_q <= qop_cfg_i;
        cq_cfg_q.create <= (qop_cmd_i == QopCreateCq);
      end
    end
  end

  assign sq_cfg_o = sq_cfg_q;
  assign cq_cfg_o = cq_cfg_q;
  assign sq_cfg_valid_o = sq_valid_q;
  assign cq_cfg_valid_o = cq_valid_q;
  assign sq_cfg_apply_o = sq_valid_q & sq_cfg_ready_i & ~clr_i;
  assign cq_cfg_apply_o = cq_valid_q & cq_cfg_ready_i & ~clr_i;
  assign qop_busy_o = ~cfg_idle;
  assign qop_err_o = qop_err_q;
  assign qop_reason_o = qop_reason_q;

  // --------------------------------------------------------------------------
  // Register reads
  // --------------------------------------------------------------------------

  assign csts_o = {shst_q, cfs_q, rdy_q};
  assign cc_o = cc_q;
  assign ctrl_state_o = state_q;
  assign check_o = check_q;

  always_comb begin
    unique case (rd_addr_i)
      OffCap:  rd_data_o = CapValue;
      OffVs:   rd_data_o = {32'h0, VsValue};
      OffCc:   rd_data_o = {cc_q, 32'h0};
      OffCsts: rd_data_o = {28'h0, csts_o, 32'h0};
      OffAqa:  rd_data_o = {aqa_q, 32'h0};
      OffAsq:  rd_data_o = {asq_q, 12'h000};
      OffAcq:  rd_data_o = {acq_q, 12'h000};
      default: rd_data_o = '0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Config channels hold their payload until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    sq_valid_q && !sq_cfg_ready_i |=> sq_valid_q && $stable(
      sq_cfg_q
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    cq_valid_q && !cq_cfg_ready_i |=> cq_valid_q && $stable(
      cq_cfg_q
  ));

  // Ready only in the ready state, and fetch only while ready
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rdy_q |-> state_q == CtrlReady || state_q == CtrlDrain);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_en_o |-> rdy_q);

  // Ready and fatal status never together
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rdy_q && cfs_q));

  // A live SQ always names a live CQ, so no completion finds its CQ deleted
  for (genvar q = 1; q < NumQ; q++) begin : g_bound_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni) sq_live_q[q] |-> cq_live_q[sq_cq_q[q]]);
  end

  // The drain request stays up until the drain is done
  assert property (@(posedge clk_i) disable iff (!rst_ni || flr_clr)
    drain_req_o && !drain_done_i |=> drain_req_o);
`endif

endmodule

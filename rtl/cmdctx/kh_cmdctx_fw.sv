// Admin mailbox and firmware window

module kh_cmdctx_fw
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    localparam int unsigned AdmTags = Cfg.admin_tags,
    localparam int unsigned NumNs = Cfg.namespaces
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic drain_i,

    // Register window
    input  kh_rb_req_t rb_req_i,
    output kh_rb_rsp_t rb_rsp_o,
    output logic       irq_o,

    // Admin entries
    input  logic            adm_wr_i,
    input  logic [TagW-1:0] adm_wr_tag_i,
    input  logic [SqeW-1:0] adm_wr_sqe_i,
    input  logic            mbox_push_i,
    input  logic [TagW-1:0] mbox_tag_i,
    input  logic [QidW-1:0] mbox_sqid_i,
    output logic            mbox_ready_o,

    // Settings for the entry checks
    output logic    [NumNs-1:0]       ns_valid_o,
    output logic    [NumNs-1:0][63:0] ns_size_o,
    output kh_fmt_t [NumNs-1:0]       ns_fmt_o,
    output logic    [      3:0]       mdts_o,

    // Completions posted by firmware
    output logic                  fc_valid_o,
    output logic       [TagW-1:0] fc_tag_o,
    output logic       [    31:0] fc_dw0_o,
    output kh_status_t            fc_status_o,
    input  logic                  fc_ready_i,

    // Host transfers of firmware slots
    output kh_walk_job_t               fw_job_o,
    output logic                       fw_job_valid_o,
    input  logic                       fw_job_ready_i,
    output logic                       xs_valid_o,
    output logic         [   TagW-1:0] xs_tag_o,
    input  logic         [AdmTags-1:0] xfer_busy_i,
    input  logic                       xd_valid_i,
    input  logic         [   TagW-1:0] xd_tag_i,
    input  kh_status_t                 xd_status_i,
    output logic                       xd_ready_o,

    // Abort
    output logic            ab_valid_o,
    output logic [QidW-1:0] ab_sqid_o,
    output logic [CidW-1:0] ab_cid_o,
    input  logic            ab_ready_i,
    input  logic            ab_res_valid_i,
    input  logic [     1:0] ab_res_reason_i,
    input  logic [TagW-1:0] ab_res_tag_i,

    output logic busy_o
);

  localparam int unsigned AdmIdxW = (AdmTags > 1) ? $clog2(AdmTags) : 1;
  localparam int unsigned MboxCntW = $clog2(AdmTags + 1);
  localparam int unsigned StatusW = $bits(kh_status_t);

  // Register offsets
  localparam logic [11:0] RegMboxStatus = 12'h000;
  localparam logic [11:0] RegMboxHead = 12'h004;
  localparam logic [11:0] RegMboxPop = 12'h008;
  localparam logic [11:0] RegEpoch = 12'h00c;
  localparam logic [11:0] RegCplTag = 12'h010;
  localparam logic [11:0] RegCplDw0 = 12'h014;
  localparam logic [11:0] RegCplStatus = 12'h018;
  localparam logic [11:0] RegCplGo = 12'h01c;
  localparam logic [11:0] RegXferCtrl = 12'h020;
  localparam logic [11:0] RegXferLen = 12'h024;
  localparam logic [11:0] RegXferGo = 12'h028;
  localparam logic [11:0] RegXferEvt = 12'h02c;
  localparam logic [11:0] RegXferEvtPop = 12'h030;
  localparam logic [11:0] RegAbortId = 12'h034;
  localparam logic [11:0] RegAbortGo = 12'h038;
  localparam logic [11:0] RegAbortResult = 12'h03c;
  localparam logic [11:0] RegOpStatus = 12'h040;
  localparam logic [11:0] RegIrqEn = 12'h044;
  localparam logic [11:0] RegMdts = 12'h048;
  localparam logic [11:0] RegAdmState = 12'h04c;
  localparam logic [11:0] RegNsBase = 12'h080;
  localparam logic [11:0] RegEntryBase = 12'h100;

  // Refusal bits in OP_STATUS
  localparam int unsigned OpStaleCpl = 0;
  localparam int unsigned OpStaleXfer = 1;
  localparam int unsigned OpStaleAbort = 2;
  localparam int unsigned OpBadCpl = 3;
  localparam int unsigned OpBadXfer = 4;
  localparam int unsigned OpBadPop = 5;
  localparam int unsigned OpBadFmt = 6;
  localparam int unsigned OpAbortBusy = 7;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [QidW-1:0] sqid;
  } mbox_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    kh_status_t      status;
  } xevt_t;

  typedef enum logic [2:0] {
    WinIdle,
    WinExec,
    WinEntry,
    WinXfer,
    WinResp
  } win_state_e;

  win_state_e                          state_q;
  kh_rb_req_t                          req_q;
  logic           [        31:0]       rdata_q;
  logic                                err_q;

  // Settings and staging registers
  logic           [         7:0]       epoch_q;
  logic           [    TagW-1:0]       cpl_tag_q;
  logic           [        31:0]       cpl_dw0_q;
  logic           [ StatusW-1:0]       cpl_status_q;
  logic           [    TagW-1:0]       xfer_tag_q;
  logic           [   SlotW-1:0]       xfer_slot_q;
  logic                                xfer_to_host_q;
  logic           [        12:0]       xfer_len_q;
  logic           [    QidW-1:0]       abort_sqid_q;
  logic           [    CidW-1:0]       abort_cid_q;
  logic           [         7:0]       op_status_q;
  logic           [         1:0]       irq_en_q;
  logic           [         3:0]       mdts_q;
  logic           [   NumNs-1:0]       ns_valid_q;
  logic           [   NumNs-1:0][63:0] ns_size_q;
  kh_fmt_t        [   NumNs-1:0]       ns_fmt_q;

  // Admin tag state
  logic           [ AdmTags-1:0]       held_q;

  // Staging registers written since the last clear and the last accepted go of their kind: CPL_TAG,
  // CPL_DW0 and CPL_STATUS; XFER_CTRL and XFER_LEN; ABORT_ID
  logic           [         2:0]       cpl_arm_q;
  logic           [         1:0]       xfer_arm_q;
  logic                                abort_arm_q;
  logic                                cpl_armed;
  logic                                xfer_armed;
  logic                                any_strobe;

  // Pending requests
  logic                                fc_valid_q;
  logic           [    TagW-1:0]       fc_tag_q;
  logic           [        31:0]       fc_dw0_q;
  kh_status_t                          fc_status_q;
  logic                                job_valid_q;
  kh_walk_job_t                        job_q;
  logic                                ab_valid_q;
  logic                                ab_busy_q;
  logic                                ab_done_q;
  logic           [         1:0]       ab_reason_q;
  logic           [    TagW-1:0]       ab_tag_q;

  // Mailbox and transfer events
  logic                                mbox_out_valid;
  mbox_t                               mbox_out;
  logic                                mbox_pop;
  logic           [MboxCntW-1:0]       mbox_count;
  logic                                xevt_out_valid;
  xevt_t                               xevt_out;
  logic                                xevt_pop;
  logic           [MboxCntW-1:0]       xevt_count;

  // Entry store
  logic                                eram_rd;
  logic           [    TagW-1:0]       eram_rd_tag;
  logic           [    SqeW-1:0]       eram_rdata;
  kh_sqe_fields_t                      eram_fields;

  // Decode
  logic                                wr;
  logic           [        11:0]       addr;
  logic           [        31:0]       wmask;
  logic           [        31:0]       wdata;
  logic                                epoch_ok;
  logic                                is_ns;
  logic           [         2:0]       ns_idx;
  logic           [         1:0]       ns_reg;
  logic                                is_entry;
  logic           [         3:0]       entry_word;
  logic           [ AdmIdxW-1:0]       cpl_aidx;
  logic           [ AdmIdxW-1:0]       xfer_aidx;
  logic                                cpl_tag_ok;
  logic                                xfer_ok;
  kh_fmt_t                             fmt_new;
  logic                                fmt_ok;
  logic                                xfer_sgl;
  logic                                exec_done;
  logic                                exec_wait;
  logic           [        31:0]       exec_rdata;
  logic                                exec_err;
  logic           [ AdmTags-1:0]       held_set;
  logic           [ AdmTags-1:0]       held_clr;

  assign wr   = req_q.write;
  assign addr = req_q.addr;
  for (genvar b = 0; b < 4; b++) begin : g_wmask
    assign wmask[8*b+:8] = {8{req_q.wstrb[b]}};
  end
  assign wdata = req_q.wdata;
  assign epoch_ok = (wdata[7:0] == epoch_q);
  assign any_strobe = (req_q.wstrb != '0);
  assign cpl_armed = &cpl_arm_q;
  assign xfer_armed = &xfer_arm_q;
  assign is_ns = (addr[11:7] == RegNsBase[11:7]) && (32'(addr[6:4]) < NumNs);
  assign ns_idx = addr[6:4];
  assign ns_reg = addr[3:2];
  assign is_entry = (addr[11:6] == RegEntryBase[11:6]);
  assign entry_word = addr[5:2];
  assign cpl_aidx = AdmIdxW'(cpl_tag_q);
  assign xfer_aidx = AdmIdxW'(xfer_tag_q);
  assign cpl_tag_ok = (32'(cpl_tag_q) < AdmTags) && held_q[cpl_aidx] && !xfer_busy_i[cpl_aidx];
  assign xfer_ok = (32'(xfer_tag_q) < AdmTags) && held_q[xfer_aidx] && !xfer_busy_i[xfer_aidx] &&
      (xfer_len_q != '0) && (xfer_len_q <= 13'd4096);

  // Formats with metadata need PI support, and PI needs metadata
  assign fmt_new = kh_fmt_t'(wdata[5:1]);
  if (Cfg.pi_en) begin : g_pi_fmt
    assign fmt_ok = fmt_new.ms8 || (fmt_new.pi_type == 2'd0);
  end else begin : g_no_pi_fmt
    assign fmt_ok = !fmt_new.ms8 && (fmt_new.pi_type == 2'd0);
  end

  // SGL for firmware transfers follows the admin entry
  if (Cfg.sgl_en) begin : g_sgl
    assign xfer_sgl = (eram_fields.psdt != 2'b00);
  end else begin : g_no_sgl
    assign xfer_sgl = 1'b0;
  end

  // Mailbox of admin entries
  kh_fifo #(
      .T    (mbox_t),
      .Depth(AdmTags)
  ) u_mbox (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (mbox_push_i),
      .in_ready_o (mbox_ready_o),
      .in_data_i  ('{tag: mbox_tag_i, sqid: mbox_sqid_i}),
      .out_valid_o(mbox_out_valid),
      .out_ready_i(mbox_pop),
      .out_data_o (mbox_out),
      .count_o    (mbox_count)
  );

  // Transfer-done events
  kh_fifo #(
      .T    (xevt_t),
      .Depth(AdmTags)
  ) u_xevt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (xd_valid_i),
      .in_ready_o (xd_ready_o),
      .in_data_i  ('{tag: xd_tag_i, status: xd_status_i}),
      .out_valid_o(xevt_out_valid),
      .out_ready_i(xevt_pop),
      .out_data_o (xevt_out),
      .count_o    (xevt_count)
  );

  // Admin entries by tag, written by hardware first
  kh_sram_sp #(
      .Width(SqeW),
      .Depth(AdmTags)
  ) u_entry_ram (
      .clk_i  (clk_i),
      .en_i   (adm_wr_i || eram_rd),
      .we_i   (adm_wr_i),
      .addr_i (adm_wr_i ? AdmIdxW'(adm_wr_tag_i) : AdmIdxW'(eram_rd_tag)),
      .wdata_i(adm_wr_sqe_i),
      .rdata_o(eram_rdata)
  );

  assign eram_fields = kh_sqe_fields_t'(eram_rdata);

  // Execute the held access
  always_comb begin
    exec_done  = 1'b1;
    exec_wait  = 1'b0;
    exec_rdata = '0;
    exec_err   = 1'b0;
    eram_rd    = 1'b0;
    eram_rd_tag = mbox_out.tag;
    mbox_pop   = 1'b0;
    xevt_pop   = 1'b0;
    held_set   = '0;
    held_clr   = '0;

    if (state_q == WinExec) begin
      if (is_entry) begin
        // Read a word of the head entry
        if (wr) begin
          exec_err = 1'b1;
        end else if (mbox_out_valid) begin
          eram_rd   = !adm_wr_i;
          exec_done = 1'b0;
          exec_wait = adm_wr_i;
        end
      end else if (is_ns) begin
        case (ns_reg)
          2'd0: exec_rdata = ns_size_q[ns_idx][31:0];
          2'd1: exec_rdata = ns_size_q[ns_idx][63:32];
          2'd2: exec_rdata = 32'({ns_fmt_q[ns_idx], ns_valid_q[ns_idx]});
          default: exec_err = 1'b1;
        endcase
      end else begin
        case (addr)
          RegMboxStatus: begin
            exec_rdata[0]    = mbox_out_valid;
            exec_rdata[1]    = xevt_out_valid;
            exec_rdata[15:8] = 8'(mbox_count);
            exec_rdata[23:16] = 8'(xevt_count);
          end
          RegMboxHead: begin
            exec_rdata = {mbox_out_valid, 7'b0, mbox_out.sqid, 7'b0, mbox_out.tag};
          end
          RegMboxPop: begin
            if (wr) begin
              mbox_pop = mbox_out_valid;
              if (mbox_out_valid) begin
                held_set[AdmIdxW'(mbox_out.tag)] = 1'b1;
              end
            end
          end
          RegEpoch:      exec_rdata = 32'(epoch_q);
          RegCplTag:     exec_rdata = 32'(cpl_tag_q);
          RegCplDw0:     exec_rdata = cpl_dw0_q;
          RegCplStatus:  exec_rdata = 32'(cpl_status_q);
          RegCplGo: begin
            // Wait for the previous completion to be taken
            if (wr && epoch_ok && cpl_tag_ok && cpl_armed) begin
              exec_done = !fc_valid_q;
              exec_wait = fc_valid_q;
              if (!fc_valid_q) begin
                held_clr[cpl_aidx] = 1'b1;
              end
            end
          end
          RegXferCtrl:   exec_rdata = {7'b0, xfer_to_host_q, 1'b0, xfer_slot_q, 7'b0, xfer_tag_q};
          RegXferLen:    exec_rdata = 32'(xfer_len_q);
          RegXferGo: begin
            if (wr && epoch_ok && xfer_ok && xfer_armed) begin
              eram_rd_tag = xfer_tag_q;
              eram_rd     = !job_valid_q && !adm_wr_i;
              exec_done   = 1'b0;
              exec_wait   = !eram_rd;
            end
          end
          RegXferEvt: begin
            exec_rdata = {xevt_out_valid, 15'(xevt_out.status), 7'b0, xevt_out.tag};
          end
          RegXferEvtPop: xevt_pop = wr && xevt_out_valid;
          RegAbortId:    exec_rdata = {abort_cid_q, 8'b0, abort_sqid_q};
          RegAbortGo:    ;
          RegAbortResult: begin
            exec_rdata = {
              7'b0,
              ab_tag_q,
              10'b0,
              ab_reason_q,
              1'b0,
              ab_done_q && (ab_reason_q != 2'd0),
              ab_busy_q,
              ab_done_q
            };
          end
          RegOpStatus:   exec_rdata = 32'(op_status_q);
          RegIrqEn:      exec_rdata = 32'(irq_en_q);
          RegMdts:       exec_rdata = 32'(mdts_q);
          RegAdmState:   exec_rdata = 32'({8'(xfer_busy_i), 8'(held_q)});
          default:       exec_err = 1'b1;
        endcase
      end
    end
  end

  // Access steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WinIdle;
      rdata_q <= '0;
      err_q   <= 1'b0;
    end else begin
      case (state_q)
        WinIdle: begin
          if (rb_req_i.valid) begin
            state_q <= WinExec;
          end
        end
        WinExec: begin
          if (exec_done) begin
            state_q <= WinResp;
            rdata_q <= exec_rdata;
            err_q   <= exec_err;
          end else if (!exec_wait) begin
            state_q <= is_entry ? WinEntry : WinXfer;
          end
        end
        WinEntry: begin
          state_q <= WinResp;
          rdata_q <= eram_rdata[32*entry_word+:32];
          err_q   <= 1'b0;
        end
        WinXfer: begin
          state_q <= WinResp;
          rdata_q <= '0;
          err_q   <= 1'b0;
        end
        WinResp: state_q <= WinIdle;
        default: state_q <= WinIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == WinIdle && rb_req_i.valid) begin
      req_q <= rb_req_i;
    end
  end

  assign rb_rsp_o = '{
          ready: (state_q == WinIdle),
          rvalid: (state_q == WinResp),
          rdata: rdata_q,
          err: err_q
      };

  // Settings, kept across a clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_tag_q      <= '0;
      cpl_dw0_q      <= '0;
      cpl_status_q   <= '0;
      xfer_tag_q     <= '0;
      xfer_slot_q    <= '0;
      xfer_to_host_q <= 1'b0;
      xfer_len_q     <= '0;
      abort_sqid_q   <= '0;
      abort_cid_q    <= '0;
      irq_en_q       <= 2'b11;
      mdts_q         <= 4'(Cfg.mdts_default);
      ns_valid_q     <= '0;
      ns_size_q      <= '0;
      ns_fmt_q       <= '0;
    end else if (state_q == WinExec && wr) begin
      case (addr)
        RegCplTag: cpl_tag_q <= TagW'((32'(cpl_tag_q) & ~wmask) | (wdata & wmask));
        RegCplDw0: cpl_dw0_q <= (cpl_dw0_q & ~wmask) | (wdata & wmask);
        RegCplStatus: begin
          cpl_status_q <= StatusW'((32'(cpl_status_q) & ~wmask) | (wdata & wmask));
        end
        RegXferCtrl: begin
          if (req_q.wstrb[0]) xfer_tag_q[7:0] <= wdata[7:0];
          if (req_q.wstrb[1]) xfer_tag_q[TagW-1:8] <= wdata[TagW-1:8];
          if (req_q.wstrb[2]) xfer_slot_q <= wdata[16+:SlotW];
          if (req_q.wstrb[3]) xfer_to_host_q <= wdata[24];
        end
        RegXferLen: xfer_len_q <= 13'((32'(xfer_len_q) & ~wmask) | (wdata & wmask));
        RegAbortId: begin
          if (req_q.wstrb[0]) abort_sqid_q <= wdata[7:0];
          if (req_q.wstrb[2]) abort_cid_q[7:0] <= wdata[23:16];
          if (req_q.wstrb[3]) abort_cid_q[15:8] <= wdata[31:24];
        end
        RegIrqEn: begin
          if (req_q.wstrb[0]) irq_en_q <= wdata[1:0];
        end
        RegMdts: begin
          if (req_q.wstrb[0]) mdts_q <= wdata[3:0];
        end
        default: ;
      endcase
      if (is_ns) begin
        case (ns_reg)
          2'd0: ns_size_q[ns_idx][31:0] <= (ns_size_q[ns_idx][31:0] & ~wmask) | (wdata & wmask);
          2'd1: ns_size_q[ns_idx][63:32] <= (ns_size_q[ns_idx][63:32] & ~wmask) | (wdata & wmask);
          2'd2: begin
            if (req_q.wstrb[0] && (fmt_ok || !wdata[0])) begin
              ns_valid_q[ns_idx] <= wdata[0];
              ns_fmt_q[ns_idx]   <= fmt_new;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Operations, cleared with the controller
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q     <= '0;
      cpl_arm_q   <= '0;
      xfer_arm_q  <= '0;
      abort_arm_q <= 1'b0;
      held_q      <= '0;
      op_status_q <= '0;
      fc_valid_q  <= 1'b0;
      job_valid_q <= 1'b0;
      ab_valid_q  <= 1'b0;
      ab_busy_q   <= 1'b0;
      ab_done_q   <= 1'b0;
      ab_reason_q <= '0;
      ab_tag_q    <= '0;
    end else if (clr_i) begin
      epoch_q     <= epoch_q + 1'b1;
      cpl_arm_q   <= '0;
      xfer_arm_q  <= '0;
      abort_arm_q <= 1'b0;
      held_q      <= '0;
      op_status_q <= '0;
      fc_valid_q  <= 1'b0;
      job_valid_q <= 1'b0;
      ab_valid_q  <= 1'b0;
      ab_busy_q   <= 1'b0;
      ab_done_q   <= 1'b0;
      ab_reason_q <= '0;
      ab_tag_q    <= '0;
    end else begin
      held_q <= (held_q | held_set) & ~held_clr;

      // Firmware completion
      if (fc_valid_q && fc_ready_i) begin
        fc_valid_q <= 1'b0;
      end
      if (held_clr != '0) begin
        fc_valid_q <= 1'b1;
      end

      // Firmware transfer job
      if (job_valid_q && fw_job_ready_i) begin
        job_valid_q <= 1'b0;
      end
      if (state_q == WinXfer) begin
        job_valid_q <= 1'b1;
      end

      // Abort
      if (ab_valid_q && ab_ready_i) begin
        ab_valid_q <= 1'b0;
      end
      if (ab_res_valid_i) begin
        ab_busy_q   <= 1'b0;
        ab_done_q   <= 1'b1;
        ab_reason_q <= ab_res_reason_i;
        ab_tag_q    <= ab_res_tag_i;
      end

      // A go takes the set-up of its kind, so the next go of that kind needs its staging registers
      // written again
      if (held_clr != '0) cpl_arm_q <= '0;
      if (state_q == WinXfer) xfer_arm_q <= '0;

      // Refusals and go writes
      if (state_q == WinExec && wr) begin
        case (addr)
          RegMboxPop: begin
            if (!mbox_out_valid) op_status_q[OpBadPop] <= 1'b1;
          end
          RegCplTag: if (any_strobe) cpl_arm_q[0] <= 1'b1;
          RegCplDw0: if (any_strobe) cpl_arm_q[1] <= 1'b1;
          RegCplStatus: if (any_strobe) cpl_arm_q[2] <= 1'b1;
          RegXferCtrl: if (any_strobe) xfer_arm_q[0] <= 1'b1;
          RegXferLen: if (any_strobe) xfer_arm_q[1] <= 1'b1;
          RegAbortId: if (any_strobe) abort_arm_q <= 1'b1;
          RegCplGo: begin
            if (!epoch_ok) op_status_q[OpStaleCpl] <= 1'b1;
            else if (!cpl_tag_ok) op_status_q[OpBadCpl] <= 1'b1;
            else if (!cpl_armed) op_status_q[OpStaleCpl] <= 1'b1;
          end
          RegXferGo: begin
            if (!epoch_ok) op_status_q[OpStaleXfer] <= 1'b1;
            else if (!xfer_ok) op_status_q[OpBadXfer] <= 1'b1;
            else if (!xfer_armed) op_status_q[OpStaleXfer] <= 1'b1;
          end
          RegAbortGo: begin
            if (!epoch_ok || !abort_arm_q) begin
              op_status_q[OpStaleAbort] <= 1'b1;
            end else if (ab_busy_q) begin
              op_status_q[OpAbortBusy] <= 1'b1;
            end else begin
              ab_valid_q  <= 1'b1;
              ab_busy_q   <= 1'b1;
              ab_done_q   <= 1'b0;
              abort_arm_q <= 1'b0;
            end
          end
          RegOpStatus: op_status_q <= op_status_q & ~wdata[7:0];
          default: ;
        endcase
        if (is_ns && ns_reg == 2'd2 && req_q.wstrb[0] && !fmt_ok && wdata[0]) begin
          op_status_q[OpBadFmt] <= 1'b1;
        end
      end
    end
  end

  // Held completion and transfer job
  always_ff @(posedge clk_i) begin
    if (held_clr != '0) begin
      fc_tag_q    <= cpl_tag_q;
      fc_dw0_q    <= cpl_dw0_q;
      fc_status_q <= kh_status_t'(cpl_status_q);
    end
    if (state_q == WinXfer) begin
      job_q <= '{
          tag: xfer_tag_q,
          to_host: xfer_to_host_q,
          sgl: xfer_sgl,
          dptr1: eram_fields.dptr1,
          dptr2: eram_fields.dptr2,
          host_len: LenW'(xfer_len_q),
          fmt: '0,
          pract: 1'b0,
          prchk: '0,
          ref_tag: '0,
          app_tag: '0,
          app_mask: '0,
          fw_slot: 1'b1,
          slot: xfer_slot_q,
          num_chunks: ChunkW'(1)
      };
    end
  end

  assign fc_valid_o     = fc_valid_q;
  assign fc_tag_o       = fc_tag_q;
  assign fc_dw0_o       = fc_dw0_q;
  assign fc_status_o    = fc_status_q;
  assign fw_job_valid_o = job_valid_q;
  assign fw_job_o       = job_q;
  assign xs_valid_o     = (state_q == WinXfer);
  assign xs_tag_o       = xfer_tag_q;
  assign ab_valid_o     = ab_valid_q;
  assign ab_sqid_o      = abort_sqid_q;
  assign ab_cid_o       = abort_cid_q;

  assign ns_valid_o     = ns_valid_q;
  assign ns_size_o      = ns_size_q;
  assign ns_fmt_o       = ns_fmt_q;
  assign mdts_o         = mdts_q;

  // Sink bits that the window does not use
  logic unused_fields;
  assign unused_fields = ^{req_q.valid, adm_wr_tag_i, eram_rd_tag, eram_fields.cdw15,
                           eram_fields.cdw14, eram_fields.cdw13, eram_fields.cdw12,
                           eram_fields.cdw11, eram_fields.cdw10, eram_fields.mptr, eram_fields.cdw3,
                           eram_fields.cdw2, eram_fields.nsid, eram_fields.cid, eram_fields.rsvd0,
                           eram_fields.fuse, eram_fields.opc, eram_fields.psdt};

  assign irq_o = (mbox_out_valid && irq_en_q[0]) || (xevt_out_valid && irq_en_q[1]);

  // Admin entries held by firmware are left out on purpose
  // A transfer job waiting for a walker in a drain is left to the clear
  assign busy_o = fc_valid_q || (job_valid_q && !drain_i) || ab_valid_q || ab_busy_q ||
      (state_q != WinIdle);

`ifndef SYNTHESIS
  // One response per accepted access
  assert property (@(posedge clk_i) disable iff (!rst_ni) rb_rsp_o.rvalid |=> !rb_rsp_o.rvalid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rb_req_i.valid && rb_rsp_o.ready |=> !rb_rsp_o.ready);

  // Requests held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    fc_valid_o && !fc_ready_i |=> fc_valid_o && $stable(
      fc_tag_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    fw_job_valid_o && !fw_job_ready_i |=> fw_job_valid_o && $stable(
      fw_job_o
  ));

  // A transfer starts only on an admin tag held by firmware
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xs_valid_o |-> (32'(xs_tag_o) < AdmTags) && held_q[xfer_aidx]);

  // A go acts only on a set-up written after the last clear and the last go of its kind, so no
  // operation begun before a clear is ever accepted, whatever epoch value it carries
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_clr != '0 |-> cpl_armed);
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == WinXfer |-> xfer_armed);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) $rose(
      ab_busy_q
  ) |-> $past(
      abort_arm_q
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clr_i |=> (cpl_arm_q == '0) && (xfer_arm_q == '0) && !abort_arm_q);

  // The mailbox never overflows, since every entry holds an admin tag
  assert property (@(posedge clk_i) disable iff (!rst_ni) mbox_push_i |-> mbox_ready_o);
`endif

endmodule

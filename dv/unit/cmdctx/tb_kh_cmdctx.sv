// kh_cmdctx testbench

module tb_kh_cmdctx;
  import kh_pkg::*;

  localparam kh_cfg_t Cfg = KhCfg;
  localparam int NumTags = Cfg.num_tags;
  localparam int AdmTags = Cfg.admin_tags;
  localparam int IoTags = NumTags - AdmTags;
  // Cycles from the offer of an admin entry, with an admin tag free, to its port handshake
  localparam int AdmPassLimit = 8;
  localparam int NumNs = Cfg.namespaces;
  localparam int Watchdog = 1500000;

  // Command classes of the model
  localparam int ClsRead = 0;
  localparam int ClsWrite = 1;
  localparam int ClsFlush = 2;
  localparam int ClsZeroes = 3;
  localparam int ClsDsm = 4;
  localparam int ClsBad = 5;
  localparam int ClsAdmin = 6;

  // Window registers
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

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------

  logic clk_i = 1'b0;
  always #1 clk_i = ~clk_i;

  logic                          rst_ni;
  logic                          clr_i;
  logic                          busy_o;
  kh_pm_ctl_t                    pm_ctl_i;
  kh_sqe_t     [NumSqeKinds-1:0] sqe_i;
  logic        [NumSqeKinds-1:0] sqe_valid_i;
  logic        [NumSqeKinds-1:0] sqe_ready_o;
  kh_walk_job_t                  walk_job_o;
  logic                          walk_job_valid_o;
  logic                          walk_job_ready_i;
  kh_media_job_t                 media_job_o;
  logic                          media_job_valid_o;
  logic                          media_job_ready_i;
  logic          [          2:0] media_room_i;
  kh_arb_set_t                   arb_set_i;
  logic [Cfg.num_queues-1:0][1:0] sq_prio_i;
  kh_evt_t       [NumEvtSrc-1:0] evt_i;
  logic          [NumEvtSrc-1:0] evt_valid_i;
  logic          [NumEvtSrc-1:0] evt_ready_o;
  kh_cpl_req_t                   cpl_req_o;
  logic                          cpl_req_valid_o;
  logic                          cpl_req_ready_i;
  kh_tag_ret_t                   tag_ret_i;
  logic                          tag_ret_valid_i;
  logic                          tag_ret_ready_o;
  logic          [  NumTags-1:0] cancel_o;
  logic                          media_cancel_o;
  kh_rb_req_t                    rb_req_i;
  kh_rb_rsp_t                    rb_rsp_o;
  logic                          irq_o;
  logic                          pi_chunk_in_i;
  logic                          pi_chunk_out_i;
  logic                          buf_chunk_out_i;
  logic                          buf_fill_out_i;
  logic                          media_fill_out_i;

  kh_cmdctx #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clr_i            (clr_i),
      .busy_o           (busy_o),
      .pm_ctl_i         (pm_ctl_i),
      .sqe_i            (sqe_i),
      .sqe_valid_i      (sqe_valid_i),
      .sqe_ready_o      (sqe_ready_o),
      .walk_job_o       (walk_job_o),
      .walk_job_valid_o (walk_job_valid_o),
      .walk_job_ready_i (walk_job_ready_i),
      .media_job_o      (media_job_o),
      .media_job_valid_o(media_job_valid_o),
      .media_job_ready_i(media_job_ready_i),
      .media_room_i     (media_room_i),
      .arb_set_i        (arb_set_i),
      .sq_prio_i        (sq_prio_i),
      .evt_i            (evt_i),
      .evt_valid_i      (evt_valid_i),
      .evt_ready_o      (evt_ready_o),
      .cpl_req_o        (cpl_req_o),
      .cpl_req_valid_o  (cpl_req_valid_o),
      .cpl_req_ready_i  (cpl_req_ready_i),
      .tag_ret_i        (tag_ret_i),
      .tag_ret_valid_i  (tag_ret_valid_i),
      .tag_ret_ready_o  (tag_ret_ready_o),
      .cancel_o         (cancel_o),
      .media_cancel_o   (media_cancel_o),
      .pi_chunk_in_i    (pi_chunk_in_i),
      .pi_chunk_out_i   (pi_chunk_out_i),
      .buf_chunk_out_i  (buf_chunk_out_i),
      .buf_fill_out_i   (buf_fill_out_i),
      .media_fill_out_i (media_fill_out_i),
      .rb_req_i         (rb_req_i),
      .rb_rsp_o         (rb_rsp_o),
      .irq_o            (irq_o)
  );

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  // One command as the model sees it
  class Cmd;
    int id;
    kh_sqe_t e;
    kh_sqe_fields_t f;
    int cls;
    kh_status_t exp;
    bit pass;
    bit tracked;
    bit track_known;
    int set;
    kh_media_job_t mj;
    kh_walk_job_t wj;
    int tag;
    // Scenario
    int err_where;
    int err_count;
    kh_status_t err_a;
    kh_status_t err_b;
    bit c0_late;
    bit media_first;
    bit slow;
    bit hold;
    bit sync_done;
    bit host_at_done;
    bit media_at_done;
    bit sent_c0;
    bit errors_sent;
    // Observed
    bit accepted;
    bit media_seen;
    bit walk_seen;
    bit c0_acc;
    bit c0_after_cancel;
    bit path_pushed;
    bit media_done_acc;
    bit host_done_acc;
    bit has_err;
    kh_status_t first_err;
    bit cancelled;
    bit drained;
    bit drain_any;
    bit abort_issued;
    int abort_reason;
    bit cpl_seen;
    kh_status_t cpl_status;
    bit done;
    // Admin
    bit adm_popped;
    bit adm_cpl_posted;
    logic [31:0] adm_dw0;
    kh_status_t adm_status;
    function new(int id_i);
      id  = id_i;
      tag = -1;
    endfunction
  endclass

  class EvReq;
    kh_evt_t ev;
    int src;
    bit acc;
    Cmd c;
  endclass

  // Model state
  int cycle;
  int tb_epoch;
  bit drain_m;
  // The entry port ready is a flop, so the drain stops it from the second cycle
  bit drain_seen;

  // Entries waiting for their channel, by kind
  Cmd sq_q[NumSqeKinds][$];
  Cmd media_q[$];
  Cmd walkw_q[$];
  // Committed I/O commands of each media kind (Read, other) and SQ class, in commit order
  Cmd kind_q[8][$];

  function automatic int order_idx(Cmd c);
    int cls;
    cls = arb_set_i.wrr ? int'(sq_prio_i[c.e.sqid]) : 0;
    return ((c.cls == ClsRead) ? 0 : 4) + cls;
  endfunction
  Cmd fail_list[$];
  Cmd adm_list[$];
  Cmd by_tag[int];
  EvReq evq[NumEvtSrc][$];
  int io_outstanding;
  int adm_held_tags[$];
  int hold_cpl_tags;

  // Transfers by firmware
  bit xfer_pending[int];
  kh_walk_job_t xfer_exp[int];
  kh_status_t xfer_status_exp[int];
  bit xfer_err_inject[int];

  // Knobs
  int rdy_walk_pct = 70;
  int rdy_media_pct = 70;
  int room_pct = 80;
  int rdy_cpl_pct = 70;
  int sqe_gap_pct = 30;
  int ev_gap_pct = 30;
  int ret_delay_max = 20;
  bit hold_returns;
  bit strict_busy = 1'b1;
  string test_name;

  int stat_cpl;
  int stat_same_cycle_done;
  int stat_cpl_peak_queue;
  int stat_fail;
  int stat_err;
  int stat_abort_hit;
  int stat_abort_miss;
  int stat_c0;
  int stat_xfer;
  // Host-to-media path: chunk ends waiting for kh_pi, in kh_pi, in port 0, and fills on their way to
  // kh_media. A null entry is a chunk end of other traffic.
  localparam int unsigned PathCapPi = 4;
  localparam int unsigned PathCapBuf = 8;
  localparam int unsigned PathCapFill = 8;
  localparam int unsigned FenceCycleBound = 5448;
  Cmd path_wait[$];
  Cmd path_pi[$];
  Cmd path_buf[$];
  Cmd path_fill[$];
  bit path_model;
  int path_bg_pct;
  int path_move_pct = 60;
  int fence_start[int];
  int stat_fenced;
  int stat_fence_max;
  int stat_path_peak;
  int stat_path_busy;
  int stat_idle_path;
  int path_peak_clear;
  int path_peak_reset;
  // Read walk jobs expected in the order their chunk 0 was taken
  bit c0_order_on;
  int c0_order_q[$];
  int c0_order_checked;
  int reuse_seen;
  int reuse_refused;
  int rate_count;
  int rate_first;
  int rate_last;

  function automatic void fail(string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    $fatal(1, "TEST FAILED: %s", msg);
  endfunction

  // Model of the entry checks and the jobs, and the entry generator
  class Model;
    bit ns_valid_m[NumNs];
    longint unsigned ns_size_m[NumNs];
    kh_fmt_t ns_fmt_m[NumNs];
    int mdts_m;
    int set_count[int];
    Cmd all_cmds[$];
    Cmd live_key[longint];
    int next_id;
    int err_pct = 15;
    int stat_dup;

    function void fail(string msg);
      $fatal(1, "TEST FAILED: %s", msg);
    endfunction

    function longint key_of(int sqid, int cid);
      return (longint'(sqid) << 16) | longint'(cid);
    endfunction

    // CID table placement: the documented XOR fold of SQID and CID into 8 bits
    function int cid_set(int sqid, int cid);
      logic [7:0] s;
      logic [7:0] q;
      q = 8'(sqid);
      s = 8'(cid) ^ 8'(cid >> 8) ^ {q[3:0], q[7:4]};
      return int'(s);
    endfunction

    function kh_status_t st(logic [2:0] sct, logic [7:0] sc, bit dnr);
      kh_status_t s;
      s = '0;
      s.dnr = dnr;
      s.sct = sct;
      s.sc = sc;
      return s;
    endfunction

    function int cls_of(logic [7:0] opc, int sqid);
      if (sqid == 0) return ClsAdmin;
      case (opc)
        8'h02:   return ClsRead;
        8'h01:   return ClsWrite;
        8'h00:   return ClsFlush;
        8'h08:   return ClsZeroes;
        8'h09:   return ClsDsm;
        default: return ClsBad;
      endcase
    endfunction

    // Entry checks of the model, in the documented order
    function void model_check(Cmd c);
      kh_sqe_fields_t f;
      int ns;
      bit lba_cmd;
      bit pi_cmd;
      bit data_cmd;
      bit dup;
      logic [64:0] last;
      longint unsigned bs;
      longint unsigned meta;
      longint unsigned bytes;
      longint unsigned limit;
      bit pract;
      f = c.f;
      c.exp = StatusOk;
      c.pass = 1'b0;
      c.tracked = 1'b0;
      c.track_known = 1'b1;
      c.set = cid_set(c.e.sqid, f.cid);
      dup = live_key.exists(key_of(c.e.sqid, f.cid));
      if (dup && !live_key[key_of(c.e.sqid, f.cid)].track_known) begin
        c.track_known = 1'b0;
      end
      if (dup && !live_key[key_of(c.e.sqid, f.cid)].tracked) begin
        dup = 1'b0;
      end
      if (c.cls == ClsAdmin) begin
        if (dup) c.exp = st(SctGeneric, ScCidConflict, 1);
      end else begin
        lba_cmd = (c.cls == ClsRead) || (c.cls == ClsWrite) || (c.cls == ClsZeroes);
        pi_cmd = lba_cmd;
        data_cmd = (c.cls == ClsRead) || (c.cls == ClsWrite) || (c.cls == ClsDsm);
        ns = int'(f.nsid) - 1;
        if (c.cls == ClsBad) begin
          c.exp = st(SctGeneric, ScInvalidOpcode, 1);
        end else if (f.fuse != 0) begin
          c.exp = st(SctGeneric, ScInvalidField, 1);
        end else if (f.psdt == 2'b11 || (!Cfg.sgl_en && f.psdt != 0)) begin
          c.exp = st(SctGeneric, ScInvalidField, 1);
        end else if (f.nsid == 0 || f.nsid > NumNs || !ns_valid_m[ns]) begin
          c.exp = st(SctGeneric, ScInvalidNs, 1);
        end else if (pi_cmd && (Cfg.pi_en ? (f.cdw12[28:26] != 0 && ns_fmt_m[ns].pi_type == 0)
                                           : (f.cdw12[29:26] != 0))) begin
          c.exp = st(SctGeneric, ScInvalidField, 1);
        end else if (data_cmd && f.psdt == 0 && f.dptr1[1:0] != 0) begin
          c.exp = st(SctGeneric, ScPrpOffsetInvalid, 1);
        end else if (dup) begin
          c.exp = st(SctGeneric, ScCidConflict, 1);
        end else begin
          last = 65'({f.cdw11, f.cdw10}) + 65'(f.cdw12[15:0]);
          bs = ns_fmt_m[ns].lbads_4k ? 4096 : 512;
          pract = Cfg.pi_en && f.cdw12[29] && ns_fmt_m[ns].pi_type != 0;
          meta = (Cfg.pi_en && ns_fmt_m[ns].ms8 && !pract) ? 8 : 0;
          bytes = (longint'(f.cdw12[15:0]) + 1) * (bs + meta);
          limit = 64'd4096 << mdts_m;
          if (lba_cmd && last >= 65'(ns_size_m[ns])) begin
            c.exp = st(SctGeneric, ScLbaOutOfRange, 1);
          end else if ((c.cls == ClsRead || c.cls == ClsWrite) && bytes > limit) begin
            c.exp = st(SctGeneric, ScInvalidField, 1);
          end
        end
      end
      c.pass = (c.exp == StatusOk);
      if (dup) stat_dup++;
    endfunction

    // Jobs the unit must send for a command that passed
    function void model_jobs(Cmd c);
      kh_sqe_fields_t f;
      int ns;
      bit pi_cmd;
      bit pract;
      longint unsigned bs;
      longint unsigned blocks;
      longint unsigned meta;
      f = c.f;
      ns = int'(f.nsid) - 1;
      pi_cmd = (c.cls == ClsRead) || (c.cls == ClsWrite) || (c.cls == ClsZeroes);
      pract = Cfg.pi_en && pi_cmd && f.cdw12[29] && ns_fmt_m[ns].pi_type != 0;
      bs = ns_fmt_m[ns].lbads_4k ? 4096 : 512;
      blocks = longint'(f.cdw12[15:0]) + 1;
      meta = (Cfg.pi_en && ns_fmt_m[ns].ms8 && !pract) ? 8 : 0;

      c.mj = '0;
      c.mj.opcode = f.opc;
      c.mj.ns = NsW'(ns);
      c.mj.slba = {f.cdw11, f.cdw10};
      c.mj.nlb = f.cdw12[15:0];
      c.mj.fmt = ns_fmt_m[ns];
      c.mj.fua = pi_cmd && f.cdw12[30];
      c.mj.dealloc = (c.cls == ClsZeroes) ? f.cdw12[25] : 1'b0;
      c.mj.pract = pract;
      if (Cfg.pi_en && pi_cmd) begin
        c.mj.ref_tag  = f.cdw14;
        c.mj.app_tag  = f.cdw15[15:0];
        c.mj.app_mask = f.cdw15[31:16];
      end
      case (c.cls)
        ClsRead, ClsWrite: c.mj.num_chunks = ChunkW'((blocks * bs + 4095) / 4096);
        ClsDsm: begin
          c.mj.num_chunks = 1;
          c.mj.slba = '0;
          c.mj.nlb = NlbW'(f.cdw10[7:0]);
          c.mj.fmt = '0;
          c.mj.dealloc = f.cdw11[2];
        end
        default: c.mj.num_chunks = 0;
      endcase

      c.wj = '0;
      c.wj.to_host = (c.cls == ClsRead);
      c.wj.sgl = Cfg.sgl_en && (f.psdt != 0);
      c.wj.dptr1 = f.dptr1;
      c.wj.dptr2 = f.dptr2;
      c.wj.host_len = (c.cls == ClsDsm) ? LenW'((int'(f.cdw10[7:0]) + 1) * 16) :
          LenW'(blocks * (bs + meta));
      c.wj.fmt = (c.cls == ClsDsm) ? '0 : ns_fmt_m[ns];
      c.wj.pract = (c.cls == ClsDsm) ? 1'b0 : pract;
      c.wj.prchk = (Cfg.pi_en && pi_cmd) ? f.cdw12[28:26] : '0;
      c.wj.ref_tag = c.mj.ref_tag;
      c.wj.app_tag = c.mj.app_tag;
      c.wj.app_mask = c.mj.app_mask;
      c.wj.num_chunks = c.mj.num_chunks;
    endfunction

    function kh_status_t rand_err();
      case ($urandom_range(
          4
      ))
        0: return st(SctGeneric, ScDataXferError, 0);
        1: return st(SctMedia, ScUnrecoveredRead, 0);
        2: return st(SctMedia, ScGuardCheck, 0);
        3: return st(SctGeneric, ScPrpOffsetInvalid, 1);
        default: return st(SctMedia, ScWriteFault, 0);
      endcase
    endfunction

    int cid_next[int];

    function int fresh_cid(int sqid);
      int cid;
      if (!cid_next.exists(sqid)) cid_next[sqid] = $urandom_range(0, 65535);
      do begin
        cid_next[sqid] = (cid_next[sqid] + 1) & 16'hffff;
        cid = cid_next[sqid];
      end while (live_key.exists(
          key_of(sqid, cid)
      ));
      return cid;
    endfunction

    function Cmd new_cmd(int sqid, logic [7:0] opc);
      Cmd c;
      c = new(next_id++);
      c.e = '0;
      c.e.sqid = QidW'(sqid);
      c.e.cqid = QidW'((sqid == 0) ? 0 : $urandom_range(1, 128));
      c.e.sq_pos = QptrW'($urandom);
      c.f = '0;
      c.f.opc = opc;
      c.f.cid = CidW'(fresh_cid(sqid));
      c.f.nsid = 1;
      c.f.dptr1 = {$urandom, $urandom} & ~64'h3;
      c.f.dptr2 = {$urandom, $urandom} & ~64'hfff;
      c.f.mptr = {$urandom, $urandom};
      c.cls = cls_of(opc, sqid);
      return c;
    endfunction

    function void finish_cmd(Cmd c);
      c.e.sqe = SqeW'(c.f);
      c.abort_reason = -1;
      c.err_where = 0;
      if ($urandom_range(99) < err_pct && c.cls != ClsAdmin) begin
        c.err_count = $urandom_range(1, 2);
        c.err_a = rand_err();
        c.err_b = rand_err();
        if (c.cls == ClsRead) c.err_where = $urandom_range(1, 3);
        else if (c.cls == ClsWrite || c.cls == ClsDsm) c.err_where = $urandom_range(1, 3);
        else c.err_where = $urandom_range(1, 2);
      end
      c.c0_late = $urandom_range(1);
      c.media_first = (c.cls == ClsRead) && ($urandom_range(99) < 20);
      all_cmds.push_back(c);
    endfunction

    // A command that passes every check, of a given class
    function Cmd good_cmd(int cls, int sqid);
      Cmd c;
      int ns;
      int valid_ns[$];
      logic [7:0] opc;
      case (cls)
        ClsRead:   opc = OpcRead;
        ClsWrite:  opc = OpcWrite;
        ClsFlush:  opc = OpcFlush;
        ClsZeroes: opc = OpcWriteZeroes;
        default:   opc = OpcDsm;
      endcase
      valid_ns.delete();
      for (int n = 0; n < NumNs; n++) if (ns_valid_m[n]) valid_ns.push_back(n);
      if (valid_ns.size() == 0) fail("no valid namespace for a good command");
      ns = valid_ns[$urandom_range(0, valid_ns.size()-1)];
      c = new_cmd(sqid, opc);
      c.f.nsid = 32'(ns + 1);
      c.f.cdw12[15:0] = 16'($urandom_range(0, ns_fmt_m[ns].lbads_4k ? 15 : 63));
      if ($urandom_range(9) == 0) c.f.cdw12[15:0] = 16'($urandom_range(0, 255));
      {c.f.cdw11, c.f.cdw10} = 64'($urandom_range(0, 1000000)) %
          (ns_size_m[ns] - 64'(c.f.cdw12[15:0]));
      c.f.cdw12[30] = $urandom_range(1);
      c.f.cdw12[25] = $urandom_range(1);
      if (Cfg.pi_en && ns_fmt_m[ns].pi_type != 0) begin
        c.f.cdw12[29] = $urandom_range(1);
        c.f.cdw12[28:26] = 3'($urandom_range(7));
      end
      c.f.cdw14 = $urandom;
      c.f.cdw15 = $urandom;
      if (Cfg.sgl_en && $urandom_range(3) == 0) c.f.psdt = 2'b01;
      if (cls == ClsDsm) begin
        c.f.cdw10 = 32'($urandom_range(0, 255));
        c.f.cdw11 = 32'($urandom_range(0, 7));
        c.f.cdw12 = '0;
      end
      if (cls == ClsFlush) begin
        c.f.cdw10 = '0;
        c.f.cdw11 = '0;
        c.f.cdw12 = '0;
      end
      finish_cmd(c);
      return c;
    endfunction

    // An entry with random fields, most of them legal
    function Cmd fuzz_cmd();
      Cmd c;
      int ns;
      c  = good_cmd($urandom_range(0, 4), $urandom_range(1, 128));
      ns = int'(c.f.nsid) - 1;
      for (int k = $urandom_range(0, 2); k > 0; k--) begin
        case ($urandom_range(
            13
        ))
          0: c.f.opc = 8'($urandom_range(3, 7) | (($urandom_range(1) == 0) ? 8'h00 : 8'h80));
          1: c.f.fuse = 2'($urandom_range(1, 3));
          2: c.f.psdt = 2'($urandom_range(1, 3));
          3: c.f.nsid = 0;
          4: c.f.nsid = 32'hffffffff;
          5: c.f.nsid = 32'($urandom_range(1, NumNs + 3));
          6: c.f.cdw12[29:26] = 4'($urandom_range(1, 15));
          7: c.f.dptr1[1:0] = 2'($urandom_range(1, 3));
          8: c.f.cdw12[15:0] = 16'($urandom_range(0, 65535));
          9: {c.f.cdw11, c.f.cdw10} = ns_size_m[ns] - 64'($urandom_range(0, 300));
          10: {c.f.cdw11, c.f.cdw10} = 64'hffffffffffffffff - 64'($urandom_range(0, 300));
          11: {c.f.cdw11, c.f.cdw10} = {$urandom, $urandom};
          12: c.f.cdw12[15:0] = 16'($urandom_range(64, 1200));
          default: c.f.cdw12 = $urandom;
        endcase
      end
      c.cls = cls_of(c.f.opc, c.e.sqid);
      finish_cmd(c);
      return c;
    endfunction

    function Cmd admin_cmd();
      Cmd c;
      c = new_cmd(0, 8'($urandom_range(0, 255)));
      c.f.nsid = $urandom;
      c.f.cdw10 = $urandom;
      c.f.cdw11 = $urandom;
      c.f.cdw12 = $urandom;
      c.f.cdw13 = $urandom;
      c.f.cdw14 = $urandom;
      c.f.cdw15 = $urandom;
      c.f.psdt = Cfg.sgl_en ? 2'($urandom_range(0, 1)) : 2'b00;
      finish_cmd(c);
      return c;
    endfunction

    // A directed entry on one namespace
    function Cmd dcmd(int cls, int sqid, int nsid, longint unsigned slba, int nlb);
      Cmd c;
      c = good_cmd(cls, sqid);
      c.f.nsid = 32'(nsid);
      c.f.cdw12[29:26] = '0;
      if (cls != ClsDsm && cls != ClsFlush) begin
        c.f.cdw12[15:0] = 16'(nlb);
        {c.f.cdw11, c.f.cdw10} = slba;
      end
      finish_cmd(c);
      return c;
    endfunction

  endclass

  Model m;

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------

  bit [NumSqeKinds-1:0] sqe_taken;
  bit [NumEvtSrc-1:0] ev_taken;
  bit ret_taken;
  typedef struct {
    int tag;
    int sqid;
    int due;
  } ret_t;
  ret_t ret_q[$];
  bit drivers_on;
  bit clearing;
  bit resetting;
  bit idle_main_stream;
  int idle_seed = 7;

  initial idle_main_stream = $test$plusargs("idle_rand");

  // Draw a path move. The draws use their own seed unless +idle_rand asks for the main stream.
  function automatic bit path_draw(int pct);
    if (idle_main_stream) return $urandom_range(99) < pct;
    return (($random(idle_seed) & 32'h7fff_ffff) % 100) < pct;
  endfunction

  // Move the path by one cycle, each segment in order and exits before entries
  // An item that enters a segment can leave it from the next cycle on, as in the
  // units, whose counts the fence reads at the clock edge.
  function automatic void move_path();
    bit fill_out;
    bit buf_out;
    bit buf_fill;
    bit pi_out;
    bit pi_in;
    Cmd item;
    fill_out = path_fill.size() > 0 && path_draw(path_move_pct);
    if (fill_out) void'(path_fill.pop_front());
    buf_out = path_buf.size() > 0 && path_fill.size() < PathCapFill && path_draw(path_move_pct);
    buf_fill = 1'b0;
    if (buf_out) begin
      item = path_buf.pop_front();
      buf_fill = path_draw(70);
      // A chunk of a cancelled command is freed at port 0 when its cancel bit is still set
      if (item != null && cancel_o[item.tag] && path_draw(50)) buf_fill = 1'b0;
      if (buf_fill) path_fill.push_back(item);
    end
    pi_out = path_pi.size() > 0 && path_buf.size() < PathCapBuf && path_draw(path_move_pct);
    if (pi_out) path_buf.push_back(path_pi.pop_front());
    pi_in = 1'b0;
    if (path_pi.size() < PathCapPi) begin
      if (path_wait.size() > 0) begin
        path_pi.push_back(path_wait.pop_front());
        pi_in = 1'b1;
      end else if (path_bg_pct > 0 && path_draw(path_bg_pct)) begin
        path_pi.push_back(null);
        pi_in = 1'b1;
      end
    end
    if (path_fill.size() > PathCapFill) fail("path model holds too many fills");
    if (path_pi.size() + path_buf.size() + path_fill.size() > stat_path_peak)
      stat_path_peak = path_pi.size() + path_buf.size() + path_fill.size();
    pi_chunk_in_i <= pi_in;
    pi_chunk_out_i <= pi_out;
    buf_chunk_out_i <= buf_out;
    buf_fill_out_i <= buf_fill;
    media_fill_out_i <= fill_out;
  endfunction

  // Compare the fence counts with the path, before the moves of this cycle
  function automatic void check_path_counts();
    if (int'(dut.u_tags.occ_pi_q) != path_pi.size() || int'(dut.u_tags.occ_buf_q) != path_buf.size() ||
        int'(dut.u_tags.occ_fill_q) != path_fill.size()) begin
      fail($sformatf("fence counts %0d, %0d and %0d against %0d, %0d and %0d on the path",
                     dut.u_tags.occ_pi_q, dut.u_tags.occ_buf_q, dut.u_tags.occ_fill_q, path_pi.size(),
                     path_buf.size(), path_fill.size()));
    end
    if (path_pi.size() + path_buf.size() + path_fill.size() > 0) begin
      stat_path_busy++;
      // The unit's clock must run while the counts follow the path
      if (!pm_ctl_i.drain && !clr_i && !busy_o) fail("busy_o low with chunk ends on the path");
    end
  endfunction

  // Fail when a tag is given to a new command while a chunk end of its cancelled old use is on the path
  function automatic void check_path_reuse(Cmd c, int tag);
    Cmd on_path[$];
    on_path = {path_pi, path_buf, path_fill};
    foreach (on_path[i]) begin
      Cmd o;
      o = on_path[i];
      if (o != null && o != c && o.tag == tag && o.cpl_seen && o.cpl_status != StatusOk)
        fail($sformatf("tag %0d given to command %0d while a chunk end of cancelled command %0d is on the path",
                       tag, c.id, o.id));
    end
  endfunction

  // Drive inputs between clock edges
  always @(negedge clk_i) begin
    bit was_taken;
    if (!rst_ni || !drivers_on || clearing || resetting) begin
      sqe_valid_i <= '0;
      evt_valid_i <= '0;
      tag_ret_valid_i <= 1'b0;
      pi_chunk_in_i <= 1'b0;
      pi_chunk_out_i <= 1'b0;
      buf_chunk_out_i <= 1'b0;
      buf_fill_out_i <= 1'b0;
      media_fill_out_i <= 1'b0;
      sqe_taken = '0;
      ev_taken  = '0;
      ret_taken = 1'b0;
    end else begin
      // Entries, each kind on its own channel
      for (int k = 0; k < NumSqeKinds; k++) begin
        was_taken = sqe_taken[k];
        if (sqe_taken[k]) begin
          sqe_valid_i[k] <= 1'b0;
          sqe_taken[k] = 1'b0;
          void'(sq_q[k].pop_front());
        end
        if ((!sqe_valid_i[k] || was_taken) && sq_q[k].size() > 0) begin
          if ($urandom_range(99) >= sqe_gap_pct) begin
            sqe_valid_i[k] <= 1'b1;
            sqe_i[k] <= sq_q[k][0].e;
          end
        end
      end

      // Events
      for (int s = 0; s < NumEvtSrc; s++) begin
        was_taken = ev_taken[s];
        if (ev_taken[s]) begin
          evt_valid_i[s] <= 1'b0;
          ev_taken[s] = 1'b0;
          void'(evq[s].pop_front());
        end
        if ((!evt_valid_i[s] || was_taken) && evq[s].size() > 0 && $urandom_range(
                99
            ) >= ev_gap_pct) begin
          evt_valid_i[s] <= 1'b1;
          evt_i[s] <= evq[s][0].ev;
        end
      end

      // Tag returns
      was_taken = ret_taken;
      if (ret_taken) begin
        tag_ret_valid_i <= 1'b0;
        ret_taken = 1'b0;
        void'(ret_q.pop_front());
      end
      if ((!tag_ret_valid_i || was_taken) && ret_q.size() > 0 && ret_q[0].due <= cycle) begin
        tag_ret_valid_i <= 1'b1;
        tag_ret_i.tag   <= TagW'(ret_q[0].tag);
        tag_ret_i.sqid  <= QidW'(ret_q[0].sqid);
      end

      // Backpressure on every output
      // kh_ptrwalk takes no walk job during a drain
      walk_job_ready_i  <= ($urandom_range(99) < rdy_walk_pct) && !pm_ctl_i.drain;
      media_job_ready_i <= ($urandom_range(99) < rdy_media_pct);
      media_room_i[0]   <= ($urandom_range(99) < room_pct);
      media_room_i[1]   <= ($urandom_range(99) < room_pct);
      media_room_i[2]   <= ($urandom_range(99) < room_pct);
      cpl_req_ready_i   <= ($urandom_range(99) < rdy_cpl_pct);

      check_path_counts();
      move_path();
    end
  end

  // Register window access, one at a time
  bit rb_lock;

  bit rb_go;
  bit rb_done;
  bit rb_op_wr;
  logic [11:0] rb_op_addr;
  logic [31:0] rb_op_wdata;
  logic [3:0] rb_op_strb;
  logic [31:0] rb_op_rdata;
  bit rb_op_err;

  // Window agent: one access at a time, one response each
  initial begin : rb_agent
    forever begin
      @(negedge clk_i);
      if (rb_go && !rb_done && rst_ni) begin
        rb_req_i.valid <= 1'b1;
        rb_req_i.write <= rb_op_wr;
        rb_req_i.addr  <= rb_op_addr;
        rb_req_i.wdata <= rb_op_wdata;
        rb_req_i.wstrb <= rb_op_wr ? rb_op_strb : 4'hf;
        do @(posedge clk_i); while (!rb_rsp_o.ready && rst_ni);
        @(negedge clk_i);
        rb_req_i.valid <= 1'b0;
        while (!rb_rsp_o.rvalid && rst_ni) @(posedge clk_i);
        rb_op_rdata = rb_rsp_o.rdata;
        rb_op_err = rb_rsp_o.err;
        rb_done = 1'b1;
      end
    end
  end

  task automatic rb_access(input bit wr, input logic [11:0] addr, input logic [31:0] wdata,
                           output logic [31:0] rdata, output bit err,
                           input logic [3:0] strb = 4'hf);
    while (rb_lock) @(posedge clk_i);
    rb_lock = 1'b1;
    rb_op_wr = wr;
    rb_op_addr = addr;
    rb_op_wdata = wdata;
    rb_op_strb = strb;
    rb_done = 1'b0;
    rb_go = 1'b1;
    while (!rb_done) @(posedge clk_i);
    rb_go = 1'b0;
    rb_done = 1'b0;
    rdata = rb_op_rdata;
    err = rb_op_err;
    rb_lock = 1'b0;
  endtask

  task automatic rb_write(input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb = 4'hf);
    logic [31:0] rdata;
    bit err;
    rb_access(1'b1, addr, wdata, rdata, err, strb);
    if (err) fail($sformatf("window write to %03h answered with an error", addr));
  endtask

  task automatic rb_read(input logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    rb_access(1'b0, addr, '0, rdata, err);
    if (err) fail($sformatf("window read of %03h answered with an error", addr));
  endtask

  // --------------------------------------------------------------------------
  // Event scripts
  // --------------------------------------------------------------------------

  task automatic send_ev(Cmd c, int src, kh_evt_kind_e kind, int tag, kh_status_t status);
    EvReq r;
    int   my_epoch;
    my_epoch = tb_epoch;
    r = new;
    r.ev.kind = kind;
    r.ev.tag = TagW'(tag);
    r.ev.status = status;
    r.src = src;
    r.c = c;
    evq[src].push_back(r);
    while (!r.acc && tb_epoch == my_epoch) @(posedge clk_i);
    repeat (3) @(posedge clk_i);
  endtask

  task automatic send_errors(Cmd c, bit host_side = 1'b0);
    int srcs[4] = '{EvSrcPtrwalk, EvSrcPi, EvSrcBuf, EvSrcMedia};
    int my_epoch;
    my_epoch = tb_epoch;
    // Use a host-side source once kh_media has sent its done event
    if (host_side) srcs[3] = EvSrcDmawr;
    send_ev(c, srcs[$urandom_range(3)], EvError, c.tag, c.err_a);
    if (tb_epoch != my_epoch) return;
    if (c.err_count > 1) begin
      send_ev(c, srcs[$urandom_range(3)], EvError, c.tag, c.err_b);
    end
    if (tb_epoch != my_epoch) return;
    c.errors_sent = 1'b1;
  endtask

  function automatic bit path_has(ref Cmd q[$], input Cmd c);
    foreach (q[i]) if (q[i] == c) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk_i);
  endtask

  // Media side of a command: chunk 0, errors and the media phase
  task automatic run_media(Cmd c);
    int my_epoch;
    my_epoch = tb_epoch;
    wait_cycles($urandom_range(1, 30));
    while (c.hold && tb_epoch == my_epoch) @(posedge clk_i);
    if (c.slow) wait_cycles($urandom_range(200, 600));
    if (tb_epoch != my_epoch) return;
    if (c.err_where == 1) send_errors(c);
    if (tb_epoch != my_epoch) return;
    if (c.cls == ClsRead) begin
      if (c.media_first) begin
        send_ev(c, EvSrcMedia, EvMediaDone, c.tag, StatusOk);
        if (tb_epoch != my_epoch) return;
        if (c.err_where != 1 || c.c0_late) begin
          c.sent_c0 = 1'b1;
          send_ev(c, EvSrcMedia, EvChunk0Ready, c.tag, StatusOk);
        end
        if (tb_epoch != my_epoch) return;
        // Host-side errors come from units that start with the walk job, which a drain never sends
        if (c.err_where == 2) begin
          while (!c.walk_seen && !c.cpl_seen && tb_epoch == my_epoch) @(posedge clk_i);
          if (tb_epoch != my_epoch) return;
          if (c.walk_seen) send_errors(c, 1'b1);
        end
        return;
      end
      if (c.err_where != 1 || c.c0_late) begin
        c.sent_c0 = 1'b1;
        send_ev(c, EvSrcMedia, EvChunk0Ready, c.tag, StatusOk);
      end
      if (tb_epoch != my_epoch) return;
      wait_cycles($urandom_range(0, 20));
      if (tb_epoch != my_epoch) return;
    end
    if (c.err_where == 2) send_errors(c);
    if (tb_epoch != my_epoch) return;
    // A Write that is not cancelled has a status, and so a fill, for every chunk before its media phase is done
    if (path_model && (c.cls == ClsWrite || c.cls == ClsDsm)) begin
      while (!(c.cancelled || c.abort_issued) && tb_epoch == my_epoch &&
             (!c.path_pushed || path_has(path_wait, c) || path_has(path_pi, c) ||
              path_has(path_buf, c) || path_has(path_fill, c))) begin
        @(posedge clk_i);
      end
      if (tb_epoch != my_epoch) return;
    end
    // Meet the host done event in one cycle on another source
    if (c.sync_done) begin
      // A cancelled command may never start its host phase
      c.media_at_done = 1'b1;
      while (!c.host_at_done && !c.cancelled && tb_epoch == my_epoch) @(posedge clk_i);
    end
    send_ev(c, EvSrcMedia, EvMediaDone, c.tag, StatusOk);
  endtask

  // Host side of a command: errors and the host phase
  task automatic run_host(Cmd c);
    int my_epoch;
    my_epoch = tb_epoch;
    wait_cycles($urandom_range(1, 40));

    // Hold the done event of the last phase until the errors of the command are in. The host phase of
    // a Read is the last one when its media phase is already done.
    while (c.media_first && c.err_where == 2 && !c.errors_sent && tb_epoch == my_epoch) begin
      @(posedge clk_i);
    end
    if (tb_epoch != my_epoch) return;
    if (c.err_where == 3) send_errors(c);
    if (tb_epoch != my_epoch) return;
    // Chunk ends of a Write or DSM enter kh_pi before kh_dmard reports the host phase done
    if (path_model && (c.cls == ClsWrite || c.cls == ClsDsm)) begin
      int chunks;
      chunks = $urandom_range(1, 3);
      for (int k = 0; k < chunks; k++) path_wait.push_back(c);
      c.path_pushed = 1'b1;
      while (path_has(path_wait, c) && tb_epoch == my_epoch) @(posedge clk_i);
      if (tb_epoch != my_epoch) return;
    end
    if (c.sync_done && !c.media_first) begin
      c.host_at_done = 1'b1;
      while (!c.media_at_done && !c.cancelled && tb_epoch == my_epoch) @(posedge clk_i);
    end
    send_ev(c, (c.cls == ClsRead) ? EvSrcDmawr : EvSrcDmard, EvHostDone, c.tag, StatusOk);
  endtask

  // Walker side of a firmware transfer
  task automatic run_xfer(int tag, bit to_host);
    int my_epoch;
    my_epoch = tb_epoch;
    wait_cycles($urandom_range(1, 30));
    if (tb_epoch != my_epoch) return;
    if (xfer_err_inject[tag]) begin
      send_ev(null, EvSrcPtrwalk, EvError, tag, m.st(SctGeneric, ScDataXferError, 0));
      if (tb_epoch != my_epoch) return;
      send_ev(null, EvSrcDmard, EvError, tag, m.st(SctMedia, ScGuardCheck, 0));
    end
    if (tb_epoch != my_epoch) return;
    send_ev(null, to_host ? EvSrcDmawr : EvSrcDmard, EvHostDone, tag, StatusOk);
  endtask

  // --------------------------------------------------------------------------
  // Monitor and checks
  // --------------------------------------------------------------------------

  int rst_edges;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) fail("cycle watchdog expired");
    // Outputs are checked from the second edge in reset, since flops start random
    if (!rst_ni) rst_edges <= rst_edges + 1;
    else rst_edges <= 0;
    if (!rst_ni && rst_edges > 0) begin
      if (walk_job_valid_o || media_job_valid_o || cpl_req_valid_o || (sqe_ready_o != '0) ||
          tag_ret_ready_o || (evt_ready_o != '0) || rb_rsp_o.ready || rb_rsp_o.rvalid) begin
        fail("a port is active in reset");
      end
    end else if (rst_ni) begin
      on_clock();
    end
    drain_seen = drain_m;
  end

  // Each accepted entry enters the model
  function automatic void on_sqe(Cmd c);
    c.accepted = 1'b1;
    if (rate_count == 0) rate_first = cycle;
    rate_last = cycle;
    rate_count++;
    m.model_check(c);
    if (drain_m && drain_seen) fail("entry taken during a drain");
    if (c.cls == ClsAdmin) begin
      if (c.pass) adm_list.push_back(c);
      else fail_list.push_back(c);
    end else begin
      io_outstanding++;
      if (!c.pass) begin
        fail_list.push_back(c);
      end else begin
        m.model_jobs(c);
        media_q.push_back(c);
        if (c.cls == ClsWrite || c.cls == ClsDsm) walkw_q.push_back(c);
      end
    end
    if (c.pass) begin
      // Track the CID like the table would
      if (!m.set_count.exists(c.set)) m.set_count[c.set] = 0;
      if (m.set_count[c.set] < 4) begin
        m.set_count[c.set]++;
        c.tracked = 1'b1;
      end
      if (m.set_count[c.set] >= 3) c.track_known = 1'b0;
      m.live_key[m.key_of(c.e.sqid, c.f.cid)] = c;
    end
  endfunction

  function automatic void release_cid(Cmd c);
    if (c.pass && m.live_key.exists(
            m.key_of(c.e.sqid, c.f.cid)
        ) && m.live_key[m.key_of(
            c.e.sqid, c.f.cid
        )] == c) begin
      m.live_key.delete(m.key_of(c.e.sqid, c.f.cid));
      if (c.tracked) m.set_count[c.set]--;
    end
  endfunction

  function automatic void bind_tag(Cmd c, int tag);
    if (c.tag >= 0 && c.tag != tag)
      fail($sformatf("command %0d seen with tags %0d and %0d", c.id, c.tag, tag));
    if (c.tag < 0) begin
      if (by_tag.exists(tag)) fail($sformatf("tag %0d given to two live commands", tag));
      check_path_reuse(c, tag);
      if (tag < AdmTags || tag >= NumTags) fail($sformatf("I/O command got tag %0d", tag));
      c.tag = tag;
      by_tag[tag] = c;
    end
  endfunction

  function automatic void check_walk(Cmd c, kh_walk_job_t got);
    kh_walk_job_t exp;
    exp = c.wj;
    exp.tag = TagW'(c.tag);
    if (got !== exp) begin
      $display("exp %p", exp);
      $display("got %p", got);
      fail($sformatf("walk job of command %0d differs", c.id));
    end
  endfunction

  // Media jobs leave by tag, not in commit order
  // Media jobs of one kind and class leave in commit order. Only a cancelled job
  // may be passed over, because the store drops it without a context.
  function automatic void check_kind_order(Cmd c);
    int k;
    k = order_idx(c);
    while (kind_q[k].size() != 0 && kind_q[k][0] != c) begin
      if (!(kind_q[k][0].cancelled || kind_q[k][0].abort_issued)) begin
        fail($sformatf("media job of command %0d left before command %0d of its kind", c.id,
                       kind_q[k][0].id));
      end
      void'(kind_q[k].pop_front());
    end
    if (kind_q[k].size() == 0) fail($sformatf("media job of command %0d out of commit order", c.id));
    else void'(kind_q[k].pop_front());
  endfunction

  function automatic void on_media(kh_media_job_t j);
    Cmd c;
    kh_media_job_t exp;
    if (!by_tag.exists(int'(j.tag))) fail($sformatf("media job for idle tag %0d", j.tag));
    c = by_tag[int'(j.tag)];
    if (c.cls == ClsAdmin || c.media_seen) fail($sformatf("unexpected media job for tag %0d", j.tag));
    check_kind_order(c);
    exp = c.mj;
    exp.tag = TagW'(c.tag);
    if (j !== exp) begin
      $display("exp %p", exp);
      $display("got %p", j);
      fail($sformatf("media job of command %0d differs", c.id));
    end
    c.media_seen = 1'b1;
    fork
      run_media(c);
    join_none
    if (c.walk_seen && (c.cls == ClsWrite || c.cls == ClsDsm)) begin
      fork
        run_host(c);
      join_none
    end
  endfunction

  function automatic void on_walk(kh_walk_job_t j);
    Cmd c;
    int tag;
    tag = int'(j.tag);
    if (j.fw_slot) begin
      kh_walk_job_t exp;
      if (!xfer_pending.exists(tag) || !xfer_pending[tag]) fail("firmware walk job not asked for");
      exp = xfer_exp[tag];
      if (j !== exp) begin
        $display("exp %p", exp);
        $display("got %p", j);
        fail("firmware walk job differs");
      end
      xfer_pending[tag] = 1'b0;
      stat_xfer++;
      fork
        run_xfer(tag, j.to_host);
      join_none
    end else if (!j.to_host) begin
      // A Write or DSM walk job follows its media job
      if (!by_tag.exists(tag)) fail($sformatf("write walk job for idle tag %0d", tag));
      c = by_tag[tag];
      if (!(c.cls == ClsWrite || c.cls == ClsDsm) || c.walk_seen)
        fail($sformatf("unexpected write walk job for tag %0d", tag));
      if (!c.media_seen) fail($sformatf("write walk job of tag %0d before its media job", tag));
      foreach (walkw_q[k]) begin
        if (walkw_q[k] == c) begin
          walkw_q.delete(k);
          break;
        end
      end
      check_walk(c, j);
      c.walk_seen = 1'b1;
      if (c.media_seen) begin
        fork
          run_host(c);
        join_none
      end
    end else begin
      if (!by_tag.exists(tag)) fail($sformatf("read walk job for idle tag %0d", tag));
      c = by_tag[tag];
      if (c.cls != ClsRead || c.walk_seen) fail("unexpected read walk job");
      if (!c.c0_acc) fail("read walk job before chunk 0 was ready");
      if (c.c0_after_cancel) fail("read walk job sent after the command was cancelled");
      // A Read cancelled after its job was picked may still get it
      if (c0_order_on && !c.cancelled) begin
        if (c0_order_q.size() == 0) fail($sformatf("read walk job of tag %0d not expected", tag));
        else if (c0_order_q[0] != tag)
          fail($sformatf("read walk job of tag %0d sent while tag %0d has been ready longer", tag,
                         c0_order_q[0]));
        else begin
          void'(c0_order_q.pop_front());
          c0_order_checked++;
        end
      end
      check_walk(c, j);
      c.walk_seen = 1'b1;
      stat_c0++;
      fork
        run_host(c);
      join_none
    end
  endfunction

  function automatic void on_event(EvReq r);
    Cmd c;
    c = r.c;
    if (c == null) return;
    case (r.ev.kind)
      EvError: begin
        if (c.media_done_acc && (c.host_done_acc || c.cls == ClsFlush || c.cls == ClsZeroes)) begin
          fail($sformatf("error event of command %0d sent after both of its phases", c.id));
        end
        if (!c.has_err && !c.abort_issued) begin
          c.has_err   = 1'b1;
          c.first_err = r.ev.status;
        end
        c.cancelled = 1'b1;
        if (c0_order_on) begin
          foreach (c0_order_q[k]) begin
            if (c0_order_q[k] == c.tag) begin
              c0_order_q.delete(k);
              break;
            end
          end
        end
      end
      EvMediaDone: c.media_done_acc = 1'b1;
      EvHostDone: c.host_done_acc = 1'b1;
      EvChunk0Ready: begin
        c.c0_acc = 1'b1;
        if (c.cancelled || drain_m) c.c0_after_cancel = 1'b1;
        else if (c0_order_on) c0_order_q.push_back(c.tag);
      end
      default: ;
    endcase
  endfunction

  function automatic void schedule_ret(int tag, int sqid);
    ret_t r;
    r.tag  = tag;
    r.sqid = sqid;
    r.due  = cycle + $urandom_range(0, ret_delay_max);
    if (hold_returns) r.due = 32'h7fffffff;
    ret_q.push_back(r);
  endfunction

  function automatic void check_abort_status(Cmd c);
    if (!c.cpl_seen || c.abort_reason < 0) return;
    if (c.abort_reason == 0) begin
      if (c.cpl_status != m.st(SctGeneric, ScAbortRequested, 0)) begin
        fail($sformatf("command %0d reported aborted but completed with %p", c.id, c.cpl_status));
      end
    end else if (c.cpl_status == m.st(SctGeneric, ScAbortRequested, 0)) begin
      fail($sformatf("command %0d reported not aborted but completed as aborted", c.id));
    end
  endfunction

  function automatic void on_cpl(kh_cpl_req_t q);
    Cmd c;
    int tag;
    int idx;
    tag = int'(q.tag);
    stat_cpl++;
    if (tag >= AdmTags && by_tag.exists(tag)) begin
      // Retired command
      c = by_tag[tag];
      if (q.sqid != c.e.sqid || q.cqid != c.e.cqid || q.cid != c.f.cid || q.dw0 != 0) begin
        fail($sformatf("completion of command %0d has wrong ids %p", c.id, q));
      end
      // A cancelled command whose media job was dropped has no media phase
      if (!c.media_done_acc && !(!c.media_seen && (c.cancelled || c.abort_issued))) begin
        fail($sformatf("command %0d retired before its media phase", c.id));
      end
      if (c.walk_seen && !c.host_done_acc) begin
        fail($sformatf("command %0d retired before its host phase", c.id));
      end
      if ((c.cls == ClsRead || c.cls == ClsWrite || c.cls == ClsDsm) && !c.walk_seen && !c.cancelled &&
          !c.drain_any && !c.abort_issued) begin
        fail($sformatf("command %0d retired without a walk job or a cancel", c.id));
      end
      // A Write or DSM cancelled before its walk job retires without one
      foreach (walkw_q[k]) begin
        if (walkw_q[k] == c) begin
          walkw_q.delete(k);
          break;
        end
      end
      if (c.has_err) begin
        if (q.status != c.first_err) begin
          fail($sformatf(
               "command %0d completed with %p, first error was %p", c.id, q.status, c.first_err));
        end
        stat_err++;
      end else if (c.abort_issued) begin
        // Checked against the abort result
      end else if (q.status != StatusOk) begin
        fail($sformatf("command %0d completed with %p", c.id, q.status));
      end
      if ((q.status != StatusOk) != cancel_o[tag]) begin
        fail($sformatf(
             "cancel of tag %0d is %0d at a completion with %p", tag, cancel_o[tag], q.status));
      end
      c.cpl_seen   = 1'b1;
      c.cpl_status = q.status;
      check_abort_status(c);
      by_tag.delete(tag);
    end else begin
      // Failed entry or firmware completion
      idx = -1;
      for (int i = 0; i < fail_list.size(); i++) begin
        if (fail_list[i].e.sqid == q.sqid && fail_list[i].f.cid == q.cid) begin
          idx = i;
          break;
        end
      end
      if (idx >= 0) begin
        c = fail_list[idx];
        fail_list.delete(idx);
        if (q.status != c.exp && !(c.drain_any && q.status == m.st(
                SctGeneric, ScAbortSqDeletion, 0
            ))) begin
          fail($sformatf("entry %0d failed with %p, model says %p", c.id, q.status, c.exp));
        end
        if (q.cqid != c.e.cqid || q.dw0 != 0) fail("failed entry completion has wrong fields");
        if ((c.cls == ClsAdmin) != (tag < AdmTags))
          fail("failed entry has a tag of the wrong kind");
        stat_fail++;
      end else begin
        for (int i = 0; i < adm_list.size(); i++) begin
          if (adm_list[i].tag == tag && adm_list[i].adm_cpl_posted) begin
            idx = i;
            break;
          end
        end
        if (idx < 0) begin
          // An entry that was still in the pipeline when a drain started
          for (int i = 0; i < media_q.size(); i++) begin
            if (media_q[i].e.sqid == q.sqid && media_q[i].f.cid == q.cid && media_q[i].drain_any &&
                q.status == m.st(
                    SctGeneric, ScAbortSqDeletion, 0
                )) begin
              c = media_q[i];
              media_q.delete(i);
              for (int k = 0; k < walkw_q.size(); k++) begin
                if (walkw_q[k] == c) begin
                  walkw_q.delete(k);
                  break;
                end
              end
              c.cpl_seen = 1'b1;
              if (c.done) fail("drained entry completed twice");
              c.done = 1'b1;
              io_outstanding--;
              release_cid(c);
              schedule_ret(tag, int'(q.sqid));
              return;
            end
          end
          fail($sformatf(
               "unexpected completion tag %0d sqid %0d cid %0d status %h",
               tag,
               q.sqid,
               q.cid,
               q.status
               ));
        end
        c = adm_list[idx];
        adm_list.delete(idx);
        if (q.sqid != 0 || q.cqid != c.e.cqid || q.cid != c.f.cid || q.dw0 != c.adm_dw0 ||
            q.status != c.adm_status) begin
          fail($sformatf("firmware completion differs: %p", q));
        end
      end
      c.cpl_seen = 1'b1;
    end
    if (c.done) fail($sformatf("command %0d completed twice", c.id));
    c.done = 1'b1;
    if (c.cls != ClsAdmin) io_outstanding--;
    release_cid(c);
    schedule_ret(tag, int'(q.sqid));
  endfunction

  int rb_rvalid_count;

  task automatic on_clock();
    // Track the depth of the retire queue
    if (dut.u_retire.u_cpl.u_ret_queue.ram_count_q + dut.u_retire.u_cpl.u_ret_queue.head_valid_q >
        stat_cpl_peak_queue) begin
      stat_cpl_peak_queue = dut.u_retire.u_cpl.u_ret_queue.ram_count_q +
          dut.u_retire.u_cpl.u_ret_queue.head_valid_q;
    end

    // Count host and media done events of one tag that meet at the port
    for (int a = 0; a < NumEvtSrc; a++) begin
      for (int b = 0; b < NumEvtSrc; b++) begin
        if (a != b && evt_valid_i[a] && evt_valid_i[b] && evt_i[a].kind == EvHostDone &&
            evt_i[b].kind == EvMediaDone && evt_i[a].tag == evt_i[b].tag &&
            (evt_ready_o[a] || evt_ready_o[b])) begin
          stat_same_cycle_done++;
        end
      end
    end

    // Time each fenced tag from its return until its batch leaves the fence
    if (!clr_i && dut.u_tags.ret_dirty) begin
      fence_start[int'(dut.u_tags.ret_idx)] = cycle;
      stat_fenced++;
    end
    if (!clr_i && dut.u_tags.finish) begin
      for (int t = 0; t < IoTags; t++) begin
        if (dut.u_tags.batch_q[t]) begin
          if (!fence_start.exists(t)) fail($sformatf("tag %0d left the fence without entering it", t + AdmTags));
          else begin
            int wait_cycles_now;
            wait_cycles_now = cycle - fence_start[t];
            if (wait_cycles_now > stat_fence_max) stat_fence_max = wait_cycles_now;
            if (wait_cycles_now > FenceCycleBound)
              fail($sformatf("tag %0d fenced for %0d cycles", t + AdmTags, wait_cycles_now));
            fence_start.delete(t);
          end
        end
      end
    end
    foreach (fence_start[t]) begin
      if (cycle - fence_start[t] > FenceCycleBound)
        fail($sformatf("tag %0d still fenced after %0d cycles", t + AdmTags, cycle - fence_start[t]));
      break;
    end

    // Work keeps the unit busy
    if (strict_busy && !clr_i && !drain_m && io_outstanding > 0 && !busy_o) begin
      fail($sformatf("busy_o low with %0d I/O commands outstanding", io_outstanding));
    end

    // Entries
    for (int k = 0; k < NumSqeKinds; k++) begin
      if (sqe_valid_i[k] && sqe_ready_o[k]) begin
        if (sq_q[k].size() == 0 || sq_q[k][0].e !== sqe_i[k]) fail("entry driver out of step");
        else begin
          on_sqe(sq_q[k][0]);
          sqe_taken[k] = 1'b1;
        end
      end
    end

    // Events
    for (int s = 0; s < NumEvtSrc; s++) begin
      if (evt_valid_i[s] && evt_ready_o[s]) begin
        evq[s][0].acc = 1'b1;
        on_event(evq[s][0]);
        ev_taken[s] = 1'b1;
      end
    end

    // Passing I/O entries take their tag at commit, in entry order
    if (dut.u_entry.st_commit_o && dut.u_entry.st_io_o) begin
      if (media_q.size() == 0) fail("I/O commit without a command");
      else begin
        Cmd b;
        b = media_q.pop_front();
        bind_tag(b, int'(dut.u_entry.st_tag_o));
        kind_q[order_idx(b)].push_back(b);
      end
    end

    // Jobs and completions
    if (media_job_valid_o && media_job_ready_i) on_media(media_job_o);
    if (walk_job_valid_o && walk_job_ready_i) on_walk(walk_job_o);
    if (cpl_req_valid_o && cpl_req_ready_i) on_cpl(cpl_req_o);
    if (tag_ret_valid_i && tag_ret_ready_o) ret_taken = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------

  function automatic int kind_of(Cmd c);
    return (c.e.sqid == '0) ? SqeAdmin : SqeIo;
  endfunction

  task automatic send(Cmd c);
    sq_q[kind_of(c)].push_back(c);
  endtask

  function automatic int unsent();
    return sq_q[SqeIo].size() + sq_q[SqeAdmin].size();
  endfunction

  task automatic wait_sent();
    int t0;
    t0 = cycle;
    while (unsent() > 0) begin
      @(posedge clk_i);
      if (cycle - t0 > 100000) fail("entries not taken");
    end
  endtask

  // Wait until every I/O command completed and every tag came back
  task automatic wait_idle(int limit = 100000);
    int t0;
    t0 = cycle;
    while (unsent() > 0 || io_outstanding > 0 || fail_list.size() > 0 || ret_q.size() > 0 ||
           media_q.size() > 0 || walkw_q.size() > 0) begin
      @(posedge clk_i);
      if (cycle - t0 > limit) begin
        // List the commands still open
        foreach (m.all_cmds[i]) begin
          Cmd o;
          o = m.all_cmds[i];
          if (!o.done && o.accepted && o.pass) begin
            $display("open: command %0d class %0d tag %0d media %0b walk %0b c0 %0b md %0b hd %0b cancel %0b",
                     o.id, o.cls, o.tag, o.media_seen, o.walk_seen, o.c0_acc, o.media_done_acc,
                     o.host_done_acc, o.cancelled);
          end
        end
        fail($sformatf(
             "not idle: sq %0d io %0d fail %0d ret %0d media %0d walk %0d",
             unsent(),
             io_outstanding,
             fail_list.size(),
             ret_q.size(),
             media_q.size(),
             walkw_q.size()
             ));
      end
    end
    wait_cycles(10);
  endtask

  task automatic check_quiet();
    int bg;
    // Chunk ends on the path keep the fence counting, so let them leave first
    bg = path_bg_pct;
    path_bg_pct = 0;
    while (path_wait.size() + path_pi.size() + path_buf.size() + path_fill.size() > 0) @(posedge clk_i);
    wait_cycles(8);
    if (busy_o) fail("busy_o high with no work");
    path_bg_pct = bg;
  endtask

  // Program the namespace table and keep the model copy
  task automatic set_ns(int n, bit valid, longint unsigned size, kh_fmt_t fmt);
    logic [31:0] op;
    bit allowed;
    rb_write(RegNsBase + 12'(16 * n), size[31:0]);
    rb_write(RegNsBase + 12'(16 * n + 4), size[63:32]);
    rb_read(RegOpStatus, op);
    rb_write(RegOpStatus, op);
    rb_write(RegNsBase + 12'(16 * n + 8), {26'b0, fmt, valid});
    m.ns_size_m[n] = size;
    allowed = Cfg.pi_en ? (fmt.ms8 || fmt.pi_type == 0) : (!fmt.ms8 && fmt.pi_type == 0);
    rb_read(RegOpStatus, op);
    if (valid && !allowed) begin
      if (!op[6]) fail("refused namespace format not reported");
    end else begin
      if (op[6]) fail("namespace format refused wrongly");
      m.ns_valid_m[n] = valid;
      m.ns_fmt_m[n]   = fmt;
    end
    begin
      logic [31:0] rd;
      rb_read(RegNsBase + 12'(16 * n + 8), rd);
      if (rd[5:0] != {m.ns_fmt_m[n], m.ns_valid_m[n]}) fail("namespace format reads back wrong");
      rb_read(RegNsBase + 12'(16 * n), rd);
      if (rd != size[31:0]) fail("namespace size reads back wrong");
    end
  endtask

  task automatic set_mdts(int v);
    logic [31:0] rd;
    rb_write(RegMdts, 32'(v));
    rb_read(RegMdts, rd);
    if (rd != 32'(v)) fail("MDTS reads back wrong");
    m.mdts_m = v;
  endtask

  task automatic setup_ns();
    kh_fmt_t fmt;
    for (int n = 0; n < NumNs; n++) begin
      fmt = '0;
      fmt.lbads_4k = n[0];
      if (Cfg.pi_en) begin
        fmt.ms8 = n[1];
        fmt.pi_type = n[1] ? 2'(n[2] ? 1 + n[0] : 3) : 2'd0;
        if (n == 6) fmt.pi_type = 0;
      end
      set_ns(n, (n != 7), 64'(2000 + 1000 * n) + ((n == 5) ? 64'h1_0000_0000 : 0), fmt);
    end
    // A format the build may refuse
    fmt = '0;
    fmt.ms8 = 1'b1;
    fmt.pi_type = 2'd1;
    set_ns(7, 1'b1, 64'd5000, fmt);
    fmt = '0;
    fmt.pi_type = 2'd2;
    set_ns(7, 1'b1, 64'd5000, fmt);
    set_ns(7, 1'b0, 64'd5000, '0);
  endtask

  // Read the epoch through the window
  task automatic get_epoch(output logic [7:0] ep);
    logic [31:0] rd;
    rb_read(RegEpoch, rd);
    ep = rd[7:0];
  endtask

  task automatic expect_op_status(logic [7:0] mask, string what);
    logic [31:0] rd;
    rb_read(RegOpStatus, rd);
    if ((rd[7:0] & mask) == 0)
      fail($sformatf("%s not reported in OP_STATUS (%02h)", what, rd[7:0]));
    rb_write(RegOpStatus, rd);
    rb_read(RegOpStatus, rd);
    if (rd[7:0] != 0) fail("OP_STATUS does not clear");
  endtask

  // --------------------------------------------------------------------------
  // Firmware agent
  // --------------------------------------------------------------------------

  // Take the head admin entry and check its words
  task automatic fw_pop(output Cmd c);
    logic [31:0] rd;
    logic [31:0] words[16];
    int tag;
    int idx;
    int t0;
    t0 = cycle;
    do begin
      rb_read(RegMboxHead, rd);
      if (cycle - t0 > 20000) fail("mailbox stays empty");
    end while (!rd[31]);
    if (!irq_o) fail("irq_o low with a mailbox entry");
    tag = int'(rd[8:0]);
    if (rd[23:16] != 0) fail("mailbox head has a nonzero SQID");
    if (tag >= AdmTags) fail($sformatf("admin entry has tag %0d", tag));
    for (int w = 0; w < 16; w++) rb_read(RegEntryBase + 12'(4 * w), words[w]);
    idx = -1;
    for (int i = 0; i < adm_list.size(); i++) begin
      if (!adm_list[i].adm_popped && adm_list[i].f.cid == words[0][31:16]) begin
        idx = i;
        break;
      end
    end
    if (idx < 0) fail("mailbox entry does not match a sent admin entry");
    c = adm_list[idx];
    for (int w = 0; w < 16; w++) begin
      if (words[w] != c.e.sqe[32*w+:32]) fail($sformatf("mailbox word %0d differs", w));
    end
    // Admin entries leave the mailbox in order
    for (int i = 0; i < idx; i++) begin
      if (!adm_list[i].adm_popped) fail("mailbox out of order");
    end
    c.tag = tag;
    rb_write(RegMboxPop, 0);
    c.adm_popped = 1'b1;
    adm_held_tags.push_back(tag);
  endtask

  // Ask for a transfer of a firmware slot and check its end
  task automatic fw_xfer(Cmd c, bit err);
    logic [7:0] ep;
    logic [31:0] rd;
    kh_walk_job_t exp;
    int len;
    bit to_host;
    int slot;
    int t0;
    len = $urandom_range(1, 4096);
    to_host = $urandom_range(1);
    slot = $urandom_range(0, 127);
    exp = '0;
    exp.tag = TagW'(c.tag);
    exp.to_host = to_host;
    exp.sgl = Cfg.sgl_en && (c.f.psdt != 0);
    exp.dptr1 = c.f.dptr1;
    exp.dptr2 = c.f.dptr2;
    exp.host_len = LenW'(len);
    exp.fw_slot = 1'b1;
    exp.slot = SlotW'(slot);
    exp.num_chunks = 1;
    xfer_exp[c.tag] = exp;
    xfer_pending[c.tag] = 1'b1;
    xfer_err_inject[c.tag] = err;
    rb_write(RegXferCtrl, {7'b0, to_host, 1'b0, 7'(slot), 7'b0, 9'(c.tag)});
    rb_write(RegXferLen, 32'(len));
    get_epoch(ep);
    rb_write(RegXferGo, 32'(ep));
    t0 = cycle;
    do begin
      rb_read(RegXferEvt, rd);
      if (cycle - t0 > 20000) fail("transfer never ends");
    end while (!rd[31]);
    if (xfer_pending[c.tag]) fail("transfer ended before its walk job");
    if (rd[8:0] != 9'(c.tag)) fail("transfer event for the wrong tag");
    if (rd[30:16] != (err ? 15'(m.st(SctGeneric, ScDataXferError, 0)) : 15'(StatusOk))) begin
      fail($sformatf("transfer status %h", rd[30:16]));
    end
    rb_write(RegXferEvtPop, 0);
  endtask

  // Post the completion of a held admin entry
  task automatic fw_complete(Cmd c);
    logic [7:0] ep;
    logic [31:0] op;
    c.adm_dw0 = $urandom;
    c.adm_status =
        m.st(3'($urandom_range(0, 1)), 8'($urandom_range(0, 255)), 1'($urandom_range(1)));
    rb_write(RegCplTag, 32'(c.tag));
    rb_write(RegCplDw0, c.adm_dw0);
    rb_write(RegCplStatus, 32'(c.adm_status));
    get_epoch(ep);
    c.adm_cpl_posted = 1'b1;
    rb_write(RegCplGo, 32'(ep));
    // A refused completion would leave the tag held by firmware
    rb_read(RegOpStatus, op);
    if (op[0] || op[3]) begin
      fail($sformatf("completion of admin tag %0d refused, OP_STATUS %h", c.tag, op));
    end
    for (int i = 0; i < adm_held_tags.size(); i++) begin
      if (adm_held_tags[i] == c.tag) begin
        adm_held_tags.delete(i);
        break;
      end
    end
  endtask

  task automatic wait_adm_done(Cmd c);
    int t0;
    t0 = cycle;
    while (!c.done) begin
      @(posedge clk_i);
      if (cycle - t0 > 20000) fail("admin completion never sent");
    end
  endtask

  // Abort by SQID and CID; returns the reason
  task automatic fw_abort(int sqid, int cid, output int reason, output int tag);
    logic [7:0] ep;
    logic [31:0] rd;
    int t0;
    rb_write(RegAbortId, {16'(cid), 8'b0, 8'(sqid)});
    get_epoch(ep);
    rb_write(RegAbortGo, 32'(ep));
    t0 = cycle;
    do begin
      rb_read(RegAbortResult, rd);
      if (cycle - t0 > 20000) begin
        $display("abort state %0d, entry hold %0b, insert %0b, commit request %0b, fail ready %0b, mailbox ready %0b",
                 dut.u_abort.state_q, dut.lk_hold, dut.ins_busy, dut.ab_commit,
                 dut.u_entry.fail_ready_i, dut.u_entry.mbox_ready_i);
        fail("abort never ends");
      end
    end while (!rd[0]);
    if (rd[1]) fail("abort busy and done together");
    reason = int'(rd[5:4]);
    tag = int'(rd[24:16]);
    if (rd[2] != (reason != 0)) fail("abort NOT_ABORTED bit does not follow the reason");
    if (reason == 0 || reason == 3) stat_abort_hit++;
    else stat_abort_miss++;
  endtask

  task automatic abort_cmd(Cmd c);
    int reason;
    int tag;
    c.abort_issued = 1'b1;
    fw_abort(c.e.sqid, c.f.cid, reason, tag);
    if (reason == 3) fail("abort reported an earlier error on a command without errors");
    if (reason == 0 && tag != c.tag) fail("abort cancelled another tag");
    if (reason == 1 && c.tracked && c.track_known && !c.done && !c.cpl_seen) begin
      // The CID entry is freed as the completion is queued, just before it is seen
      wait_cycles(6);
      if (!c.cpl_seen) fail($sformatf("abort missed tracked live command %0d", c.id));
    end
    c.abort_reason = reason;
    check_abort_status(c);
  endtask

  // --------------------------------------------------------------------------
  // Reset and clear
  // --------------------------------------------------------------------------

  task automatic model_reset(bit keep_settings);
    tb_epoch++;
    path_wait.delete();
    path_pi.delete();
    path_buf.delete();
    path_fill.delete();
    fence_start.delete();
    foreach (sq_q[k]) sq_q[k].delete();
    media_q.delete();
    walkw_q.delete();
    foreach (kind_q[k]) kind_q[k].delete();
    fail_list.delete();
    adm_list.delete();
    by_tag.delete();
    m.live_key.delete();
    m.set_count.delete();
    ret_q.delete();
    for (int s = 0; s < NumEvtSrc; s++) evq[s].delete();
    xfer_pending.delete();
    adm_held_tags.delete();
    io_outstanding = 0;
    if (!keep_settings) begin
      for (int n = 0; n < NumNs; n++) begin
        m.ns_valid_m[n] = 1'b0;
        m.ns_size_m[n]  = 0;
        m.ns_fmt_m[n]   = '0;
      end
      m.mdts_m = Cfg.mdts_default;
    end
  endtask

  task automatic do_reset(int cycles, Cmd first);
    @(negedge clk_i);
    // The driver may run after this task in the same step, while rst_ni is still high
    resetting = 1'b1;
    rst_ni   <= 1'b0;
    rb_req_i <= '0;
    rb_lock = 1'b0;
    model_reset(1'b0);
    repeat (cycles) @(negedge clk_i);
    // Release a little after the edge and offer an entry at once
    #0.2;
    rst_ni = 1'b1;
    resetting = 1'b0;
    if (first != null) begin
      sq_q[kind_of(first)].push_back(first);
      sqe_valid_i[kind_of(first)] = 1'b1;
      sqe_i[kind_of(first)] = first.e;
    end
  endtask

  // The clear pulse that kh_pm sends after a drain; the neighbours are cleared
  // with it, so they drop what they offer
  task automatic clear_pulse();
    @(negedge clk_i);
    clearing = 1'b1;
    clr_i <= 1'b1;
    sqe_valid_i <= '0;
    evt_valid_i <= '0;
    tag_ret_valid_i <= 1'b0;
    sqe_taken = '0;
    ev_taken  = '0;
    ret_taken = 1'b0;
    model_reset(1'b1);
    @(negedge clk_i);
    clr_i <= 1'b0;
    clearing = 1'b0;
    pm_ctl_i.drain <= 1'b0;
    pm_ctl_i.stop_fetch <= 1'b0;
    drain_m = 1'b0;
  endtask

  // Drain, then the clear pulse that kh_pm sends
  task automatic drain_and_clear();
    int t0;
    @(negedge clk_i);
    pm_ctl_i.drain <= 1'b1;
    pm_ctl_i.stop_fetch <= 1'b1;
    drain_m = 1'b1;
    foreach (m.all_cmds[i]) if (!m.all_cmds[i].done) m.all_cmds[i].drain_any = 1'b1;
    t0 = cycle;
    // Commands whose walk job waits for a walker stay in flight until the clear
    wait_cycles(200);
    while (busy_o) begin
      @(posedge clk_i);
      if (cycle - t0 > 50000) fail("busy_o stays high in a drain");
    end
    wait_cycles(4);
    clear_pulse();
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  // Each check with its status, then random fields
  task automatic test_checks();
    Cmd c;
    int ns4k;
    int ns512;
    $display("checks: directed entries");
    set_mdts(3);
    ns512 = 0;
    ns4k = 1;
    m.err_pct = 0;

    // Opcode, FUSE, PSDT
    c = m.good_cmd(ClsRead, 3);
    c.f.opc = 8'h05;
    c.cls = ClsBad;
    m.finish_cmd(c);
    send(c);
    c = m.good_cmd(ClsRead, 3);
    c.f.opc = 8'h80;
    c.cls = ClsBad;
    m.finish_cmd(c);
    send(c);
    c = m.good_cmd(ClsWrite, 3);
    c.f.fuse = 2'b01;
    m.finish_cmd(c);
    send(c);
    c = m.good_cmd(ClsWrite, 3);
    c.f.fuse = 2'b10;
    m.finish_cmd(c);
    send(c);
    c = m.good_cmd(ClsRead, 3);
    c.f.psdt = 2'b11;
    m.finish_cmd(c);
    send(c);
    c = m.good_cmd(ClsRead, 3);
    c.f.psdt = 2'b01;
    c.f.dptr1[1:0] = 2'b01;
    m.finish_cmd(c);
    send(c);
    c = m.good_cmd(ClsWrite, 3);
    c.f.psdt = 2'b10;
    m.finish_cmd(c);
    send(c);

    // NSID
    c = m.good_cmd(ClsRead, 4);
    c.f.nsid = 0;
    m.finish_cmd(c);
    send(c);
    c = m.good_cmd(ClsRead, 4);
    c.f.nsid = 32'hffffffff;
    m.finish_cmd(c);
    send(c);
    c = m.good_cmd(ClsFlush, 4);
    c.f.nsid = 32'hffffffff;
    m.finish_cmd(c);
    send(c);
    c = m.good_cmd(ClsRead, 4);
    c.f.nsid = 32'(NumNs + 1);
    m.finish_cmd(c);
    send(c);
    c = m.good_cmd(ClsRead, 4);
    c.f.nsid = 8;
    m.finish_cmd(c);
    send(c);
    c = m.good_cmd(ClsDsm, 4);
    c.f.nsid = 0;
    m.finish_cmd(c);
    send(c);

    // LBA range at the edges
    send(m.dcmd(ClsRead, 5, 1, m.ns_size_m[0] - 1, 0));
    send(m.dcmd(ClsRead, 5, 1, m.ns_size_m[0], 0));
    send(m.dcmd(ClsWrite, 5, 1, m.ns_size_m[0] - 10, 9));
    send(m.dcmd(ClsWrite, 5, 1, m.ns_size_m[0] - 10, 10));
    send(m.dcmd(ClsZeroes, 5, 1, 64'hffffffffffffff00, 16'hffff));
    send(m.dcmd(ClsRead, 5, 6, m.ns_size_m[5] - 5, 4));
    send(m.dcmd(ClsRead, 5, 6, m.ns_size_m[5] - 4, 4));
    send(m.dcmd(ClsRead, 5, 6, 64'h0000_0000_ffff_fffe, 4));
    send(m.dcmd(ClsRead, 5, 1, 64'hffff_ffff_0000_0000, 0));

    // Transfer size against MDTS (32 KiB): 64 blocks of 512 B fit, 65 do not
    send(m.dcmd(ClsRead, 6, 1, 0, 63));
    send(m.dcmd(ClsRead, 6, 1, 0, 64));
    send(m.dcmd(ClsWrite, 6, 2, 0, 7));
    send(m.dcmd(ClsWrite, 6, 2, 0, 8));
    send(m.dcmd(ClsZeroes, 6, 2, 0, 100));
    send(m.dcmd(ClsDsm, 6, 2, 0, 0));

    // PRINFO against the format
    c = m.dcmd(ClsRead, 7, 1, 0, 0);
    c.f.cdw12[28:26] = 3'b100;
    m.finish_cmd(c);
    send(c);
    c = m.dcmd(ClsRead, 7, 1, 0, 0);
    c.f.cdw12[29] = 1'b1;
    m.finish_cmd(c);
    send(c);
    c = m.dcmd(ClsWrite, 7, 3, 0, 0);
    c.f.cdw12[28:26] = 3'b111;
    m.finish_cmd(c);
    send(c);
    c = m.dcmd(ClsWrite, 7, 3, 0, 0);
    c.f.cdw12[29] = 1'b1;
    m.finish_cmd(c);
    send(c);
    c = m.dcmd(ClsZeroes, 7, 7, 0, 0);
    c.f.cdw12[28:26] = 3'b001;
    m.finish_cmd(c);
    send(c);
    c = m.dcmd(ClsRead, 7, 3, 0, 3);
    c.f.cdw12[29] = 1'b1;
    m.finish_cmd(c);
    send(c);

    // PRP1 offset
    c = m.good_cmd(ClsRead, 8);
    c.f.psdt = 0;
    c.f.dptr1[1:0] = 2'b10;
    m.finish_cmd(c);
    send(c);
    c = m.good_cmd(ClsDsm, 8);
    c.f.psdt = 0;
    c.f.dptr1[1:0] = 2'b01;
    m.finish_cmd(c);
    send(c);
    c = m.good_cmd(ClsFlush, 8);
    c.f.psdt = 0;
    c.f.dptr1[1:0] = 2'b11;
    m.finish_cmd(c);
    send(c);

    // Duplicate CID on one SQ, and the same CID on another
    c = m.good_cmd(ClsFlush, 9);
    c.hold = 1'b1;
    send(c);
    wait_sent();
    wait_cycles(10);
    begin
      Cmd d;
      d = m.good_cmd(ClsRead, 9);
      d.f.cid = c.f.cid;
      m.finish_cmd(d);
      send(d);
      d = m.good_cmd(ClsRead, 10);
      d.f.cid = c.f.cid;
      m.finish_cmd(d);
      send(d);
      d = m.good_cmd(ClsRead, 9);
      d.f.cid = c.f.cid;
      d.f.opc = 8'h44;
      d.cls = ClsBad;
      m.finish_cmd(d);
      send(d);
      d = m.admin_cmd();
      d.f.cid = 16'h1234;
      m.finish_cmd(d);
      send(d);
    end
    wait_sent();
    wait_cycles(50);
    c.hold = 1'b0;
    wait_idle();
    if (m.stat_dup < 2) fail("duplicate CID cases not seen");

    // Back-to-back entries in one CID set fill its four ways, then duplicates
    $display("checks: one CID set filled back to back");
    begin
      Cmd same [$];
      Cmd d;
      int base;
      sqe_gap_pct = 0;
      base = $urandom_range(0, 255);
      for (int i = 0; i < 6; i++) begin
        d = m.good_cmd(ClsFlush, 60);
        d.f.cid = 16'((base ^ (i * 16'h0101)) | (i << 8));
        d.f.cid = {d.f.cid[15:8], 8'(base) ^ d.f.cid[15:8]};
        d.hold = 1'b1;
        m.finish_cmd(d);
        same.push_back(d);
        send(d);
      end
      wait_sent();
      foreach (same[i]) begin
        d = m.good_cmd(ClsWrite, 60);
        d.f.cid = same[i].f.cid;
        m.finish_cmd(d);
        send(d);
      end
      wait_sent();
      wait_cycles(20);
      foreach (same[i]) same[i].hold = 1'b0;
      wait_idle();
      sqe_gap_pct = 30;
    end

    $display("checks: random fields");
    for (int i = 0; i < 1500; i++) begin
      send(m.fuzz_cmd());
      if (i % 100 == 99) wait_sent();
    end
    wait_idle();
  endtask

  // Tag pool exhaustion, the admin reserve, and each kind passing the other
  task automatic test_tags();
    Cmd held[$];
    Cmd c;
    Cmd adm[$];
    Cmd popped[$];
    int t0;
    m.err_pct = 0;
    rdy_media_pct = 100;
    rdy_walk_pct = 100;
    sqe_gap_pct = 0;

    $display("tags: fill every I/O tag");
    for (int i = 0; i < IoTags; i++) begin
      c = m.good_cmd(ClsFlush, 1 + (i % 128));
      c.hold = 1'b1;
      held.push_back(c);
      send(c);
    end
    wait_sent();
    c = m.good_cmd(ClsRead, 20);
    c.hold = 1'b1;
    held.push_back(c);
    send(c);
    t0 = cycle;
    while (cycle - t0 < 300) begin
      @(posedge clk_i);
      if (sqe_valid_i[SqeIo] && sqe_ready_o[SqeIo])
        fail("I/O entry taken with every I/O tag in use");
    end
    if (!busy_o) fail("busy_o low with I/O tags in use");

    $display("tags: admin passes an I/O entry that waits for a tag");
    c = m.admin_cmd();
    send(c);
    t0 = cycle;
    while (!c.accepted) begin
      @(posedge clk_i);
      if (cycle - t0 > AdmPassLimit) fail("admin entry held behind an I/O entry without a tag");
    end
    if (sq_q[SqeIo].size() != 1) fail("I/O entry taken with every I/O tag in use");
    fw_pop(c);
    fw_complete(c);
    wait_adm_done(c);

    $display("tags: release one I/O tag");
    held[0].hold = 1'b0;
    wait_sent();

    $display("tags: admin reserve with every I/O tag in use");
    c = m.admin_cmd();
    send(c);
    wait_sent();
    fw_pop(c);
    fw_complete(c);
    wait_adm_done(c);
    foreach (held[i]) held[i].hold = 1'b0;
    wait_idle();
    check_quiet();

    $display("tags: admin entries use their own tags");
    for (int i = 0; i < AdmTags; i++) begin
      c = m.admin_cmd();
      adm.push_back(c);
      send(c);
    end
    wait_sent();
    for (int i = 0; i < AdmTags; i++) begin
      fw_pop(c);
      popped.push_back(c);
    end
    check_quiet();

    $display("tags: I/O passes an admin entry that waits for a tag");
    c = m.admin_cmd();
    adm.push_back(c);
    send(c);
    for (int i = 0; i < 20; i++) send(m.good_cmd(i % 5, 30 + i));
    wait_sent();
    begin
      logic [31:0] rd;
      rb_read(RegMboxStatus, rd);
      if (rd[0]) fail("admin entry reached the mailbox without a tag");
    end
    // A second admin entry stalls only its own channel
    c = m.admin_cmd();
    adm.push_back(c);
    send(c);
    for (int i = 0; i < 8; i++) send(m.good_cmd(i % 5, 50 + i));
    t0 = cycle;
    while (cycle - t0 < 200) begin
      @(posedge clk_i);
      if (sqe_valid_i[SqeAdmin] && sqe_ready_o[SqeAdmin])
        fail("second admin entry taken without a tag");
    end
    if (sq_q[SqeAdmin].size() != 1) fail("admin channel did not stall on the second admin entry");
    if (sq_q[SqeIo].size() != 0) fail("I/O entries held behind admin entries without a tag");

    $display("tags: complete admin entries, the waiting ones follow");
    fw_complete(popped[0]);
    wait_adm_done(popped[0]);
    fw_pop(c);
    popped.push_back(c);
    fw_complete(popped[1]);
    wait_adm_done(popped[1]);
    wait_sent();
    fw_pop(c);
    popped.push_back(c);
    wait_idle();
    for (int i = 2; i < popped.size(); i++) begin
      fw_complete(popped[i]);
      wait_adm_done(popped[i]);
    end
    wait_idle();
    check_quiet();
  endtask

  // Every opcode and format with backpressure on every output
  task automatic test_dispatch();
    m.err_pct = 0;
    for (int i = 0; i < 800; i++) begin
      send(m.good_cmd($urandom_range(0, 4), $urandom_range(1, 128)));
      if (i % 50 == 49) wait_sent();
    end
    wait_idle();
    check_quiet();
    if (stat_c0 < 50) fail("too few read walk jobs");

    // Entries that pass are taken at one every two cycles without backpressure
    $display("dispatch: entry rate");
    rdy_walk_pct  = 100;
    rdy_media_pct = 100;
    rdy_cpl_pct   = 100;
    sqe_gap_pct   = 0;
    for (int i = 0; i < 200; i++) begin
      Cmd c;
      c = m.good_cmd((i % 2 == 0) ? ClsWrite : ClsRead, 1 + (i % 128));
      c.f.psdt = 2'b00;
      c.f.nsid = 1;
      c.f.cdw12[29:26] = '0;
      c.f.cdw12[15:0] = 16'd7;
      {c.f.cdw11, c.f.cdw10} = 64'(i);
      m.finish_cmd(c);
      c.err_where = 0;
      send(c);
    end
    wait_cycles(2);
    rate_count = 0;
    wait_sent();
    $display("dispatch: %0d entries in %0d cycles", rate_count, rate_last - rate_first + 1);
    if ((rate_last - rate_first + 1) > 2 * rate_count + 4)
      fail("entry rate below one per two cycles");
    wait_idle();
    check_quiet();
  endtask

  // Both phases before retire, and the first error wins
  task automatic test_retire();
    Cmd c;
    m.err_pct = 0;
    $display("retire: directed cases");
    // Read: error before chunk 0, chunk 0 after the cancel
    c = m.good_cmd(ClsRead, 2);
    c.err_where = 1;
    c.err_count = 2;
    c.c0_late = 1;
    c.err_a = m.st(SctMedia, ScUnrecoveredRead, 0);
    c.err_b = m.st(SctGeneric, ScDataXferError, 0);
    send(c);
    // Read: error before chunk 0 and no chunk 0
    c = m.good_cmd(ClsRead, 2);
    c.err_where = 1;
    c.err_count = 1;
    c.c0_late = 0;
    c.err_a = m.st(SctMedia, ScGuardCheck, 0);
    send(c);
    // Read: media phase done before chunk 0
    c = m.good_cmd(ClsRead, 2);
    c.media_first = 1;
    send(c);
    // Read: media phase done, then chunk 0, then an error
    c = m.good_cmd(ClsRead, 2);
    c.media_first = 1;
    c.err_where = 2;
    c.err_count = 1;
    c.err_a = m.st(SctMedia, ScRefTagCheck, 0);
    send(c);
    // Write: two errors on the host side
    c = m.good_cmd(ClsWrite, 2);
    c.err_where = 3;
    c.err_count = 2;
    c.err_a = m.st(SctMedia, ScAppTagCheck, 0);
    c.err_b = m.st(SctMedia, ScWriteFault, 0);
    send(c);
    // Flush and Write Zeroes with an error
    c = m.good_cmd(ClsFlush, 2);
    c.err_where = 2;
    c.err_count = 1;
    c.err_a = m.st(SctGeneric, ScInternalError, 0);
    send(c);
    c = m.good_cmd(ClsZeroes, 2);
    send(c);
    wait_idle();

    $display("retire: host and media done of one tag in one cycle, with and without errors");
    ev_gap_pct = 0;
    for (int i = 0; i < 80; i++) begin
      c = m.good_cmd((i % 2 == 0) ? ClsWrite : ClsRead, 3);
      c.sync_done = 1'b1;
      c.media_first = 1'b0;
      c.slow = 1'b0;
      c.hold = 1'b0;
      if (i % 4 == 3) begin
        c.err_where = 2;
        c.err_count = 2;
        c.err_a = m.st(SctMedia, ScWriteFault, 0);
        c.err_b = m.st(SctGeneric, ScDataXferError, 0);
      end
      send(c);
    end
    wait_idle();
    if (stat_same_cycle_done < 5) fail($sformatf("done events of one tag met in one cycle only %0d times", stat_same_cycle_done));

    $display("retire: 300 commands finish while completions are held back");
    begin
      Cmd held[$];
      for (int i = 0; i < 300 && i < IoTags - 8; i++) begin
        c = m.good_cmd(ClsFlush, 1 + (i % 120));
        c.err_where = 0;
        c.hold = 1'b1;
        held.push_back(c);
        send(c);
      end
      wait_sent();
      foreach (held[i]) while (!held[i].media_seen) @(posedge clk_i);
      // Let every media phase end at once while no completion is taken
      rdy_cpl_pct = 0;
      foreach (held[i]) held[i].hold = 1'b0;
      wait_cycles(2000);
      if (stat_cpl_peak_queue < 100)
        fail($sformatf("retire queue held only %0d commands", stat_cpl_peak_queue));
      rdy_cpl_pct = 70;
      wait_idle();
    end
    c = m.good_cmd(ClsDsm, 2);
    c.err_where = 1;
    c.err_count = 1;
    c.err_a = m.st(SctMedia, ScDeallocated, 0);
    send(c);
    wait_idle();

    $display("retire: random phases and errors from every source");
    m.err_pct  = 40;
    ev_gap_pct = 5;
    for (int i = 0; i < 600; i++) begin
      send(m.good_cmd($urandom_range(0, 4), $urandom_range(1, 128)));
      if (i % 40 == 39) wait_sent();
    end
    wait_idle();
    check_quiet();
    if (stat_err < 100) fail("too few errors reported");
  endtask


  // Read walk jobs leave in the order their chunk 0 became ready
  task automatic test_walk_order();
    Cmd reads[$];
    int tags[$];
    int n;
    int total;
    m.err_pct = 0;
    c0_order_on = 1'b1;
    total = 0;

    $display("walk_order: chunk 0 in falling tag order with the walk job output held");
    for (int round = 0; round < 4; round++) begin
      reads.delete();
      n = 8 + 8 * round;
      rdy_walk_pct = 0;
      for (int i = 0; i < n; i++) begin
        Cmd c;
        c = m.good_cmd(ClsRead, 1 + (i % 16));
        c.err_where = 0;
        c.media_first = 1'b0;
        c.slow = 1'b0;
        c.hold = 1'b1;
        reads.push_back(c);
        send(c);
      end
      wait_sent();

      // Entries that fail a check, such as MDTS, complete at once and are left out
      foreach (reads[i]) while (!reads[i].media_seen && !reads[i].done) @(posedge clk_i);
      for (int i = reads.size() - 1; i >= 0; i--) begin
        if (!reads[i].media_seen) begin
          reads.delete(i);
          n--;
        end
      end

      // Release chunk 0 from the highest tag down, one at a time
      reads.rsort(c) with (c.tag);
      foreach (reads[i]) begin
        reads[i].hold = 1'b0;
        while (!reads[i].c0_acc) @(posedge clk_i);
        wait_cycles(6);
      end
      total += n;
      if (c0_order_q.size() + c0_order_checked != total)
        fail($sformatf("round %0d: %0d chunk 0 events recorded", round,
                       c0_order_q.size() + c0_order_checked));

      // Let the walk jobs go, now and then held again
      rdy_walk_pct = 60;
      wait_idle();
      if (c0_order_q.size() != 0) fail($sformatf("%0d read walk jobs not sent", c0_order_q.size()));
      $display("walk_order: round %0d, %0d read walk jobs in order", round, c0_order_checked);
    end

    $display("walk_order: new Reads ready while older ones wait, with cancels in the queue");
    rdy_walk_pct = 20;
    ev_gap_pct = 10;
    for (int i = 0; i < 300; i++) begin
      Cmd c;
      c = m.good_cmd(ClsRead, $urandom_range(1, 128));
      if ($urandom_range(9) == 0) begin
        c.err_where = 2;
        c.err_count = 1;
        c.err_a = m.st(SctMedia, ScUnrecoveredRead, 0);
      end else begin
        c.err_where = 0;
      end
      send(c);
      if (i % 50 == 49) wait_sent();
    end
    wait_idle();
    if (c0_order_q.size() != 0) fail($sformatf("%0d read walk jobs not sent", c0_order_q.size()));
    $display("walk_order: %0d read walk jobs checked", c0_order_checked);
    c0_order_on = 1'b0;
    check_quiet();
  endtask


  // Cancelled Writes under saturating Write traffic: every fenced tag comes back within the bound
  task automatic test_fence();
    Cmd c;
    Cmd live[$];
    Cmd held[$];
    m.err_pct = 0;
    path_model = 1'b1;
    path_bg_pct = 90;
    ret_delay_max = 4;

    // Hold all but 4 I/O tags with Flushes, so that the Writes reuse their few tags soon after they return
    $display("fence: Flushes hold all but 4 I/O tags");
    for (int i = 0; i < IoTags - 4; i++) begin
      c = m.good_cmd(ClsFlush, 1 + (i % 120));
      c.err_where = 0;
      c.hold = 1'b1;
      held.push_back(c);
      send(c);
    end
    wait_sent();
    foreach (held[i]) while (!held[i].media_seen) @(posedge clk_i);
    path_move_pct = 15;

    $display("fence: Writes and DSM with aborts and errors, other chunk ends on the path in most cycles");
    for (int i = 0; i < 1200; i++) begin
      c = m.good_cmd(($urandom_range(9) == 0) ? ClsDsm : ClsWrite, $urandom_range(1, 128));
      c.hold = 1'b0;
      c.slow = 1'b0;
      c.sync_done = 1'b0;
      if ($urandom_range(5) == 0) begin
        c.err_where = $urandom_range(2, 3);
        c.err_count = 1;
        c.err_a = m.st(SctMedia, ScWriteFault, 0);
      end else begin
        c.err_where = 0;
      end
      send(c);
      live.push_back(c);
      // Abort some Writes while they move data
      if (i % 8 == 7) begin
        wait_cycles($urandom_range(5, 60));
        foreach (live[k]) begin
          if (live[k].media_seen && !live[k].host_done_acc && !live[k].abort_issued &&
              live[k].err_where == 0) begin
            abort_cmd(live[k]);
            break;
          end
        end
      end
      if (i % 100 == 99) begin
        wait_sent();
        $display("fence: %0d commands sent, %0d tags fenced, longest fence %0d cycles", i + 1, stat_fenced,
                 stat_fence_max);
        live.delete();
      end
    end
    foreach (held[i]) held[i].hold = 1'b0;
    path_move_pct = 60;
    wait_idle();

    $display("fence: the path stops while cancelled Writes retire, then moves again");
    begin
      Cmd stopped[$];
      for (int i = 0; i < 40; i++) begin
        c = m.good_cmd(ClsWrite, $urandom_range(1, 128));
        c.hold = 1'b0;
        c.slow = 1'b0;
        c.sync_done = 1'b0;
        c.err_where = 3;
        c.err_count = 1;
        c.err_a = m.st(SctGeneric, ScDataXferError, 0);
        stopped.push_back(c);
        send(c);
      end
      foreach (stopped[i]) while (!stopped[i].host_done_acc && !stopped[i].done) @(posedge clk_i);
      path_move_pct = 0;
      foreach (stopped[i]) while (!stopped[i].done) @(posedge clk_i);
      wait_cycles(2000);
      if (fence_start.size() == 0) fail("no tag fenced while the path stood still");
      $display("fence: %0d tags fenced while the path stood still", fence_start.size());
      path_move_pct = 60;
    end
    wait_idle();
    path_bg_pct = 0;
    wait_cycles(100);
    if (fence_start.size() != 0) fail($sformatf("%0d tags still fenced", fence_start.size()));
    if (stat_fenced < 100) fail($sformatf("only %0d tags were fenced", stat_fenced));
    $display("fence: %0d tags fenced, longest fence %0d cycles against %0d, path peak %0d", stat_fenced,
             stat_fence_max, FenceCycleBound, stat_path_peak);
    path_model = 1'b0;
    check_quiet();
  endtask

  // Abort hit, miss, after completion, an earlier error, and tag reuse
  task automatic test_abort();
    Cmd c;
    Cmd d;
    int reason;
    int tag;
    m.err_pct = 0;

    $display("abort: hit on a held command");
    c = m.dcmd(ClsWrite, 11, 1, 0, 3);
    c.hold = 1'b1;
    c.err_where = 0;
    send(c);
    wait_sent();
    wait_cycles(20);
    abort_cmd(c);
    if (c.abort_reason != 0) fail("abort of a live command missed");
    if (!cancel_o[c.tag]) fail("cancel not set by an abort");
    wait_cycles(2);
    if (!media_cancel_o) fail("media_cancel_o low while an aborted command waits for its media phase");
    c.hold = 1'b0;
    wait_idle();
    if (media_cancel_o) fail("media_cancel_o high with no command in flight");

    $display("abort: miss");
    fw_abort(11, 16'hbeef, reason, tag);
    if (reason != 1) fail("abort of an unknown CID did not miss");
    fw_abort(0, 16'h0, reason, tag);
    if (reason != 1) fail("abort of an unknown admin CID did not miss");

    $display("abort: after completion");
    c = m.good_cmd(ClsRead, 12);
    send(c);
    wait_idle();
    c.abort_issued = 1'b1;
    fw_abort(12, int'(c.f.cid), reason, tag);
    if (reason != 1) fail("abort of a completed command did not miss");

    $display("abort: earlier error wins");
    c = m.dcmd(ClsWrite, 13, 1, 0, 3);
    c.hold = 1'b1;
    c.err_where = 3;
    c.err_count = 1;
    c.err_a = m.st(SctMedia, ScGuardCheck, 0);
    send(c);
    wait_sent();
    while (!c.cancelled) @(posedge clk_i);
    fw_abort(13, int'(c.f.cid), reason, tag);
    if (reason != 3) fail($sformatf("abort after an error gave reason %0d", reason));
    c.hold = 1'b0;
    wait_idle();

    $display("abort: a Write queued for its walk job, with Writes behind it");
    begin
      Cmd ws[$];
      rdy_walk_pct = 0;
      // The walk job output and its queue take the first Writes, the rest wait in the Write queue
      for (int i = 0; i < 7; i++) begin
        c = m.dcmd(ClsWrite, 14, 1, 64 * i, 3);
        c.hold = 1'b1;
        c.err_where = 0;
        ws.push_back(c);
        send(c);
      end
      wait_sent();
      foreach (ws[i]) while (!ws[i].media_seen) @(posedge clk_i);
      wait_cycles(20);
      if (ws[4].walk_seen) fail("queued Write walk job left with the output held");
      abort_cmd(ws[4]);
      if (ws[4].abort_reason != 0) fail("abort of a queued Write missed");
      rdy_walk_pct = 70;
      foreach (ws[i]) ws[i].hold = 1'b0;
      wait_idle();
      if (ws[4].walk_seen) fail("walk job of the aborted queued Write was sent");
      if (!ws[5].walk_seen || !ws[6].walk_seen) fail("Writes behind an aborted queue head never got their walk job");
    end

    $display("abort: tag reuse race, swept over the retire time");
    rdy_cpl_pct   = 100;
    ret_delay_max = 0;
    for (int off = 0; off < 40; off++) begin
      Cmd filler[$];
      // Keep only one I/O tag free, so the next entry reuses the retired tag
      for (int i = 0; i < IoTags - 1; i++) begin
        d = m.good_cmd(ClsFlush, 1 + (i % 120));
        d.hold = 1'b1;
        d.err_where = 0;
        filler.push_back(d);
        send(d);
      end
      c = m.good_cmd(ClsFlush, 125);
      c.hold = 1'b1;
      c.err_where = 0;
      send(c);
      d = m.good_cmd(ClsFlush, 125);
      d.err_where = 0;
      d.hold = 1'b1;
      wait_sent();
      // Media jobs leave one at a time, so let every held command have its job first
      foreach (filler[i]) while (!filler[i].media_seen) @(posedge clk_i);
      while (!c.media_seen) @(posedge clk_i);
      wait_cycles(20);
      send(d);
      fork
        begin
          wait_cycles(off / 2);
          c.hold = 1'b0;
        end
        begin
          wait_cycles(20 - (off % 20));
          abort_cmd(c);
        end
        begin
          // Hold the abort's context read back, as a busy context port would,
          // so that the tag can be reused between the lookup and the commit
          int t0;
          @(negedge clk_i);
          force dut.ctx_ab_gnt = 1'b0;
          t0 = cycle;
          while (dut.u_abort.state_q != 3'd3 && cycle - t0 < 300) @(posedge clk_i);
          wait_cycles((off * 7) % 17);
          @(negedge clk_i);
          release dut.ctx_ab_gnt;
        end
      join
      wait_cycles(50);
      if (d.accepted && d.tag >= 0 && !d.done && cancel_o[d.tag]) begin
        fail($sformatf("abort cancelled the command that reused tag %0d", d.tag));
      end
      if (d.tag == c.tag) reuse_seen++;
      if (d.tag == c.tag && c.abort_reason == 2) reuse_refused++;
      d.hold = 1'b0;
      foreach (filler[i]) filler[i].hold = 1'b0;
      wait_idle();
    end
    $display("abort: tag reused in %0d of 40 sweeps, abort refused on a reused tag in %0d",
             reuse_seen, reuse_refused);
    if (reuse_seen < 30) fail("tag reuse race not reached");

    // Reuse the tag at each cycle around the abort's context read
    $display("abort: tag reused at each cycle around the context read, cycle %0d", cycle);
    for (int k = 0; k < 5; k++) begin
      Cmd filler [$];
      int reason;
      int tag;
      for (int i = 0; i < IoTags - 1; i++) begin
        d = m.good_cmd(ClsFlush, 1 + (i % 120));
        d.hold = 1'b1;
        d.err_where = 0;
        filler.push_back(d);
        send(d);
      end
      wait_sent();
      // Pick a CID whose set has a free way, so the abort finds the command
      c = m.good_cmd(ClsFlush, 126);
      while (m.set_count.exists(
          m.cid_set(126, int'(c.f.cid))
      ) && m.set_count[m.cid_set(
          126, int'(c.f.cid)
      )] >= 4) begin
        c.f.cid = CidW'(m.fresh_cid(126));
      end
      m.finish_cmd(c);
      c.hold = 1'b1;
      c.err_where = 0;
      send(c);
      wait_sent();
      wait_cycles(40);
      d = m.good_cmd(ClsFlush, 126);
      d.err_where = 0;
      d.hold = 1'b1;
      send(d);
      @(negedge clk_i);
      force dut.ctx_ab_gnt = 1'b0;
      fork
        abort_cmd(c);
        begin
          while (dut.u_abort.state_q != 3'd3) @(posedge clk_i);
          c.hold = 1'b0;
          while (!d.accepted) @(posedge clk_i);
          repeat (k) @(posedge clk_i);
          @(negedge clk_i);
          release dut.ctx_ab_gnt;
        end
      join
      while (!d.media_seen) @(posedge clk_i);
      if (d.tag != c.tag) fail("reuse window test did not reuse the tag");
      if (c.abort_reason != 2)
        fail($sformatf("abort of a reused tag gave reason %0d", c.abort_reason));
      wait_cycles(20);
      if (cancel_o[d.tag]) fail($sformatf("abort cancelled the reused tag at offset %0d", k));
      d.hold = 1'b0;
      foreach (filler[i]) filler[i].hold = 1'b0;
      wait_idle();
    end
    test_abort_pass_race();
    check_quiet();
  endtask

  // Hold an abort between its context compare and its pass through the tag
  // state pipeline, and retire and reuse its tag at every offset around it
  task automatic test_abort_pass_race();
    int seen_aborted;
    int seen_retired;
    int seen_reused;
    bit reused_at_release;
    Cmd c;
    Cmd d;
    seen_aborted = 0;
    seen_retired = 0;
    seen_reused  = 0;
    $display("abort: tag retired and reused while the abort waits for its pass, cycle %0d", cycle);
    rdy_cpl_pct   = 100;
    ret_delay_max = 0;
    for (int k = 0; k < 48; k++) begin
      Cmd filler[$];
      int t_rel;
      for (int i = 0; i < IoTags - 1; i++) begin
        d = m.good_cmd(ClsFlush, 1 + (i % 120));
        d.hold = 1'b1;
        d.err_where = 0;
        filler.push_back(d);
        send(d);
      end
      wait_sent();
      c = m.good_cmd(ClsFlush, 127);
      while (m.set_count.exists(
          m.cid_set(127, int'(c.f.cid))
      ) && m.set_count[m.cid_set(
          127, int'(c.f.cid)
      )] >= 4) begin
        c.f.cid = CidW'(m.fresh_cid(127));
      end
      m.finish_cmd(c);
      c.hold = 1'b1;
      c.err_where = 0;
      send(c);
      wait_sent();
      while (!c.media_seen) @(posedge clk_i);
      wait_cycles(20);
      d = m.good_cmd(ClsFlush, 127);
      d.err_where = 0;
      d.hold = 1'b1;
      send(d);
      @(negedge clk_i);
      force dut.ab_commit = 1'b0;
      fork
        abort_cmd(c);
        begin
          // Let the abort compare, then end the command and release the pass k cycles later
          while (dut.u_abort.state_q != 3'd5) @(posedge clk_i);
          wait_cycles(2);
          c.hold = 1'b0;
          t_rel = cycle;
          while (cycle - t_rel < k) @(posedge clk_i);
          @(negedge clk_i);
          reused_at_release = (d.tag >= 0);
          release dut.ab_commit;
        end
      join
      while (!d.media_seen) @(posedge clk_i);
      wait_cycles(20);
      if (d.tag != c.tag) fail("pass race test did not reuse the tag");
      if (cancel_o[d.tag]) fail($sformatf("abort cancelled the reused tag at offset %0d", k));
      if (c.abort_reason == 0) seen_aborted++;
      else if (c.abort_reason != 2)
        fail($sformatf("abort of a retiring tag gave reason %0d at offset %0d", c.abort_reason, k));
      else if (reused_at_release) seen_reused++;
      else seen_retired++;
      d.hold = 1'b0;
      foreach (filler[i]) filler[i].hold = 1'b0;
      wait_idle();
    end
    $display("abort: pass race over 48 offsets: %0d aborted, %0d refused after the retire, %0d after the reuse",
             seen_aborted, seen_retired, seen_reused);
    if (seen_aborted == 0) fail("pass race never aborted the command before its retire");
    if (seen_retired == 0) fail("pass race never passed between the retire and the reuse");
    if (seen_reused == 0) fail("pass race never passed after the reuse");
  endtask

  // Merge strobed bytes into the settings and read them back
  task automatic check_setting_strobes();
    logic [11:0] regs[6];
    logic [31:0] masks[6];
    logic [31:0] exp[6];
    logic [31:0] wdata;
    logic [31:0] bytes;
    logic [31:0] rd;
    logic [3:0] strb;
    regs = '{RegCplTag, RegCplDw0, RegCplStatus, RegXferCtrl, RegXferLen, RegAbortId};
    masks = '{
        32'h0000_01ff,
        32'hffff_ffff,
        32'h0000_7fff,
        32'h017f_01ff,
        32'h0000_1fff,
        32'hffff_00ff
    };
    foreach (regs[r]) begin
      exp[r] = $urandom & masks[r];
      rb_write(regs[r], exp[r]);
    end
    for (int i = 0; i < 200; i++) begin
      int r;
      r = $urandom_range(0, 5);
      wdata = $urandom;
      strb = 4'($urandom);
      // Keep the bytes of one field strobed together
      if (regs[r] == RegXferCtrl || regs[r] == RegCplTag) strb[1] = strb[0];
      if (regs[r] == RegAbortId) strb[3] = strb[2];
      for (int b = 0; b < 4; b++) bytes[8*b+:8] = {8{strb[b]}};
      exp[r] = ((exp[r] & ~bytes) | (wdata & bytes)) & masks[r];
      rb_write(regs[r], wdata, strb);
      rb_read(regs[r], rd);
      if ((rd & masks[r]) != exp[r]) begin
        fail($sformatf(
             "register %03h reads %08h after a write of %08h with strobes %b, expected %08h",
             regs[r],
             rd & masks[r],
             wdata,
             strb,
             exp[r]
             ));
      end
    end
  endtask

  // Admin mailbox both ways, refusals and the interrupt
  task automatic test_mailbox();
    Cmd c;
    Cmd adm[$];
    logic [31:0] rd;
    logic [7:0] ep;
    bit err;
    m.err_pct = 0;

    $display("mailbox: empty");
    rb_read(RegMboxStatus, rd);
    if (rd[0] || irq_o) fail("mailbox not empty after reset");
    rb_write(RegMboxPop, 0);
    expect_op_status(8'h20, "pop of an empty mailbox");
    rb_access(1'b0, 12'h7f0, '0, rd, err);
    if (!err) fail("unmapped read not refused");
    rb_access(1'b1, 12'h0fc, '0, rd, err);
    if (!err) fail("unmapped write not refused");

    $display("mailbox: byte strobes on the settings");
    check_setting_strobes();

    $display("mailbox: entries, transfers and completions");
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 3; i++) begin
        c = m.admin_cmd();
        send(c);
      end
      for (int i = 0; i < 6; i++) send(m.good_cmd($urandom_range(0, 4), $urandom_range(1, 128)));
      wait_sent();
      for (int i = 0; i < 3; i++) begin
        fw_pop(c);
        adm.push_back(c);
      end
      foreach (adm[i]) begin
        if ($urandom_range(1)) fw_xfer(adm[i], $urandom_range(3) == 0);
        if ($urandom_range(1)) fw_xfer(adm[i], 1'b0);
        fw_complete(adm[i]);
        wait_adm_done(adm[i]);
      end
      adm.delete();
      wait_idle();
    end

    $display("mailbox: refusals");
    c = m.admin_cmd();
    send(c);
    wait_sent();
    wait_cycles(10);
    if (!irq_o) fail("irq_o low with an entry in the mailbox");
    rb_write(RegIrqEn, 0);
    wait_cycles(2);
    if (irq_o) fail("irq_o not masked");
    rb_write(RegIrqEn, 3);
    // Completion before the pop
    rb_read(RegMboxHead, rd);
    rb_write(RegCplTag, {23'b0, rd[8:0]});
    get_epoch(ep);
    rb_write(RegCplGo, 32'(ep));
    expect_op_status(8'h08, "completion of an entry still in the mailbox");
    fw_pop(c);
    // Bad transfer lengths
    rb_write(RegXferCtrl, 32'(c.tag));
    rb_write(RegXferLen, 0);
    rb_write(RegXferGo, 32'(ep));
    expect_op_status(8'h10, "transfer of length 0");
    rb_write(RegXferLen, 4097);
    rb_write(RegXferGo, 32'(ep));
    expect_op_status(8'h10, "transfer of 4097 bytes");
    // Tag above the admin tags, with tag bit 8 set
    rb_write(RegXferCtrl, 32'(9'h100 | 9'(c.tag)));
    rb_write(RegXferLen, 512);
    rb_write(RegXferGo, 32'(ep));
    expect_op_status(8'h10, "transfer of a tag above the admin tags");
    // Completion and second transfer while a transfer runs
    xfer_err_inject[c.tag] = 1'b0;
    begin
      kh_walk_job_t exp;
      exp = '0;
      exp.tag = TagW'(c.tag);
      exp.sgl = Cfg.sgl_en && (c.f.psdt != 0);
      exp.dptr1 = c.f.dptr1;
      exp.dptr2 = c.f.dptr2;
      exp.host_len = 512;
      exp.fw_slot = 1'b1;
      exp.slot = 7'd3;
      exp.num_chunks = 1;
      xfer_exp[c.tag] = exp;
      xfer_pending[c.tag] = 1'b1;
      rdy_walk_pct = 0;
      rb_write(RegXferCtrl, {16'h0003, 7'b0, 9'(c.tag)});
      rb_write(RegXferLen, 512);
      rb_write(RegXferGo, 32'(ep));
      rb_read(RegAdmState, rd);
      if (!rd[8+c.tag]) fail("transfer not shown busy");
      rb_write(RegXferGo, 32'(ep));
      expect_op_status(8'h10, "second transfer on a busy tag");
      rb_write(RegCplTag, 32'(c.tag));
      rb_write(RegCplGo, 32'(ep));
      expect_op_status(8'h08, "completion during a transfer");
      rdy_walk_pct = 70;
      do rb_read(RegXferEvt, rd); while (!rd[31]);
      rb_write(RegXferEvtPop, 0);
    end
    fw_complete(c);
    wait_adm_done(c);
    wait_idle();
    check_quiet();
  endtask

  // Operations from an earlier enable are refused
  task automatic test_epoch();
    Cmd c;
    logic [7:0] ep0;
    logic [7:0] ep1;
    logic [31:0] rd;
    m.err_pct = 0;
    c = m.admin_cmd();
    send(c);
    wait_sent();
    fw_pop(c);
    get_epoch(ep0);
    for (int i = 0; i < 30; i++) send(m.good_cmd($urandom_range(0, 4), $urandom_range(1, 128)));
    wait_sent();
    $display("epoch: drain and clear");
    drain_and_clear();
    get_epoch(ep1);
    if (ep1 != ep0 + 8'd1) fail("epoch did not advance on the clear");
    rb_read(RegMboxStatus, rd);
    if (rd[0]) fail("mailbox kept entries across the clear");
    $display("epoch: stale operations");
    rb_write(RegCplTag, 32'(c.tag));
    rb_write(RegCplGo, 32'(ep0));
    expect_op_status(8'h01, "stale completion");
    rb_write(RegXferCtrl, 32'(c.tag));
    rb_write(RegXferLen, 64);
    rb_write(RegXferGo, 32'(ep0));
    expect_op_status(8'h02, "stale transfer");
    rb_write(RegAbortGo, 32'(ep0));
    expect_op_status(8'h04, "stale abort");
    rb_write(RegCplGo, 32'(ep1));
    expect_op_status(8'h08, "completion of a tag the clear freed");
    wait_cycles(20);
    if (cpl_req_valid_o) fail("a refused operation sent a completion");
    $display("epoch: traffic after the clear");
    for (int i = 0; i < 100; i++) send(m.good_cmd($urandom_range(0, 4), $urandom_range(1, 128)));
    c = m.admin_cmd();
    send(c);
    wait_sent();
    fw_pop(c);
    fw_xfer(c, 1'b0);
    fw_complete(c);
    wait_adm_done(c);
    wait_idle();
    check_quiet();
    test_epoch_wrap();
  endtask

  // Operations set up before 256 clears carry the current epoch value again, and are still refused
  task automatic test_epoch_wrap();
    Cmd c;
    Cmd held[$];
    logic [7:0] ep0;
    logic [7:0] ep1;
    logic [31:0] rd;
    bit found;
    $display("epoch: set-up of every operation on a held tag, then 256 clears");
    c = m.admin_cmd();
    send(c);
    wait_sent();
    fw_pop(c);
    get_epoch(ep0);
    rb_write(RegCplTag, 32'(c.tag));
    rb_write(RegCplDw0, 32'h5A5A_0001);
    rb_write(RegCplStatus, 32'(m.st(SctGeneric, ScInternalError, 1'b0)));
    rb_write(RegXferCtrl, {7'b0, 1'b1, 1'b0, 7'd5, 7'b0, 9'(c.tag)});
    rb_write(RegXferLen, 256);
    rb_write(RegAbortId, {16'(c.f.cid), 8'b0, 8'd0});
    for (int i = 0; i < 256; i++) begin
      clear_pulse();
      wait_cycles(2);
    end
    get_epoch(ep1);
    if (ep1 != ep0) fail($sformatf("epoch %0d after 256 clears, expected %0d", ep1, ep0));

    $display("epoch: the same admin tag held again in the new epoch");
    found = 1'b0;
    for (int i = 0; i < AdmTags && !found; i++) begin
      Cmd a;
      a = m.admin_cmd();
      send(a);
      wait_sent();
      fw_pop(a);
      held.push_back(a);
      found = (a.tag == c.tag);
    end
    if (!found) fail("admin tag of the stale set-up never held again");

    $display("epoch: stale go writes with the wrapped epoch value");
    rb_write(RegCplGo, 32'(ep0));
    expect_op_status(8'h01, "completion set up before 256 clears");
    rb_write(RegXferGo, 32'(ep0));
    expect_op_status(8'h02, "transfer set up before 256 clears");
    rb_write(RegAbortGo, 32'(ep0));
    expect_op_status(8'h04, "abort set up before 256 clears");
    wait_cycles(20);
    if (cpl_req_valid_o) fail("a stale go sent a completion");
    if (walk_job_valid_o) fail("a stale go started a transfer");
    rb_read(RegAdmState, rd);
    if (rd[15:8] != 0) fail("a stale go marked a transfer busy");
    rb_read(RegAbortResult, rd);
    if (rd[1:0] != 0) fail("a stale go started an abort");

    $display("epoch: a go needs its own set-up after each accepted go");
    rb_write(RegCplTag, 32'(c.tag));
    rb_write(RegCplGo, 32'(ep0));
    expect_op_status(8'h01, "completion with only CPL_TAG written");

    $display("epoch: fresh operations on every held tag");
    foreach (held[i]) begin
      fw_xfer(held[i], 1'b0);
      fw_complete(held[i]);
      wait_adm_done(held[i]);
    end
    wait_idle();
    check_quiet();
  endtask

  // Drain: no new entries, issued work finishes
  task automatic test_drain();
    Cmd c;
    Cmd r1;
    Cmd r2;
    Cmd late;
    Cmd w;
    int t0;
    m.err_pct = 0;
    rdy_media_pct = 100;
    rdy_walk_pct = 100;
    $display("drain: commands in every state");
    r1 = m.good_cmd(ClsRead, 40);
    r1.media_first = 1;
    r1.hold = 1'b1;
    send(r1);
    r2 = m.good_cmd(ClsRead, 40);
    r2.hold = 1'b1;
    send(r2);
    for (int i = 0; i < 20; i++) begin
      c = m.good_cmd($urandom_range(0, 4), 41);
      c.slow = 1'b1;
      send(c);
    end
    wait_sent();
    while (walkw_q.size() > 0) @(posedge clk_i);
    // A Write whose walk job is still queued when the drain starts
    rdy_walk_pct = 0;
    w = m.good_cmd(ClsWrite, 44);
    send(w);
    wait_sent();
    while (!w.media_seen) @(posedge clk_i);
    wait_cycles(10);
    // One entry still in the pipeline when the drain starts
    sqe_gap_pct = 0;
    late = m.good_cmd(ClsWrite, 42);
    send(late);
    while (!late.accepted) @(posedge clk_i);
    @(negedge clk_i);
    pm_ctl_i.drain <= 1'b1;
    pm_ctl_i.stop_fetch <= 1'b1;
    drain_m = 1'b1;
    foreach (m.all_cmds[i]) if (!m.all_cmds[i].done) m.all_cmds[i].drain_any = 1'b1;
    release_cid(late);
    late.exp  = m.st(SctGeneric, ScAbortSqDeletion, 0);
    late.pass = 1'b0;
    void'(media_q.pop_back());
    void'(walkw_q.pop_back());
    fail_list.push_back(late);
    // Nothing is taken
    c = m.good_cmd(ClsRead, 43);
    send(c);
    t0 = cycle;
    while (cycle - t0 < 200) begin
      @(posedge clk_i);
      if (sqe_ready_o != '0) fail("entry taken in a drain");
    end
    // The entry stays offered until the clear drops it
    // A read whose media phase is done and chunk 0 never comes
    r1.hold = 1'b0;
    r2.hold = 1'b0;
    t0 = cycle;
    while (!r1.done || !r2.done || !late.done) begin
      @(posedge clk_i);
      if (cycle - t0 > 50000) fail("drain does not finish");
    end
    // The queued walk job keeps no busy_o in a drain
    t0 = cycle;
    while (busy_o) begin
      @(posedge clk_i);
      if (cycle - t0 > 20000) fail("busy_o stays high in the drain");
    end
    if (w.done || !walk_job_valid_o) fail("queued write walk job left in a drain");
    clear_pulse();
    if (walk_job_valid_o) fail("walk job kept across the clear");
    rdy_walk_pct = 70;
    wait_idle();
    check_quiet();

    $display("drain: Reads with their media phase done that wait for a walker");
    begin
      Cmd rds[$];
      int n_done;
      rdy_walk_pct = 0;
      // The walk job output and its queue hold a few jobs, so most of these Reads wait
      for (int i = 0; i < 8; i++) begin
        c = m.good_cmd(ClsRead, 45);
        c.media_first = 1;
        rds.push_back(c);
        send(c);
      end
      wait_sent();
      t0 = cycle;
      foreach (rds[i]) begin
        while (!(rds[i].c0_acc && rds[i].media_done_acc)) begin
          @(posedge clk_i);
          if (cycle - t0 > 20000) fail("Reads never reached chunk 0 and media done");
        end
      end
      wait_cycles(10);
      foreach (rds[i]) if (rds[i].done) fail("Read retired before its walk job was taken");
      if (!walk_job_valid_o) fail("no Read walk job offered");
      @(negedge clk_i);
      pm_ctl_i.drain <= 1'b1;
      pm_ctl_i.stop_fetch <= 1'b1;
      drain_m = 1'b1;
      foreach (m.all_cmds[i]) if (!m.all_cmds[i].done) m.all_cmds[i].drain_any = 1'b1;
      t0 = cycle;
      while (busy_o || cycle - t0 < 4) begin
        @(posedge clk_i);
        if (cycle - t0 > 20000) fail("busy_o stays high in the drain");
      end
      wait_cycles(50);
      n_done = 0;
      foreach (rds[i]) n_done += rds[i].done;
      $display("drain: %0d of 8 waiting Reads retired in the drain", n_done);
      if (n_done == 0) fail("no waiting Read retired in the drain");
      if (n_done == 8) fail("a Read whose walk job was out retired in the drain");
      clear_pulse();
      rdy_walk_pct = 70;
      wait_idle();
      check_quiet();
    end

    $display("drain: every tag is free after the clear");
    rdy_media_pct = 70;
    for (int i = 0; i < IoTags; i++) begin
      c = m.good_cmd(ClsFlush, 1 + (i % 128));
      send(c);
      if (i % 64 == 63) wait_sent();
    end
    wait_idle();
    check_quiet();
  endtask

  // Everything at once, with a reset in mid traffic
  task automatic test_random();
    Cmd c;
    // The firmware thread keeps its own handle, because the sender thread writes c meanwhile
    Cmd fw_cmd;
    Cmd adm [$];
    Cmd live[$];
    m.err_pct = 15;
    // Chunk ends of the Writes and of other traffic on the path
    path_model = 1'b1;
    path_bg_pct = 30;
    for (int phase = 0; phase < 3; phase++) begin
      $display("random: phase %0d", phase);
      fork
        begin
          for (int i = 0; i < 700; i++) begin
            case ($urandom_range(
                9
            ))
              0: send(m.fuzz_cmd());
              1: if (unsent() < 4) send(m.admin_cmd());
              default: begin
                c = m.good_cmd($urandom_range(0, 4), $urandom_range(1, 128));
                c.slow = ($urandom_range(9) == 0);
                send(c);
              end
            endcase
            if (i % 30 == 29) wait_sent();
          end
          wait_sent();
        end
        begin
          // Firmware: mailbox and aborts
          for (int k = 0; k < 25; k++) begin
            wait_cycles($urandom_range(50, 300));
            foreach (by_tag[t]) begin
              if (!by_tag[t].has_err && by_tag[t].err_where == 0 && !by_tag[t].abort_issued &&
                  by_tag[t].track_known && !by_tag[t].done) begin
                live.push_back(by_tag[t]);
              end
            end
            if (live.size() > 0) begin
              fw_cmd = live[$urandom_range(0, live.size()-1)];
              abort_cmd(fw_cmd);
            end
            live.delete();
            foreach (adm_list[i]) begin
              if (!adm_list[i].adm_popped) begin
                fw_pop(fw_cmd);
                if ($urandom_range(1)) fw_xfer(fw_cmd, $urandom_range(3) == 0);
                fw_complete(fw_cmd);
                break;
              end
            end
          end
        end
      join
      // Finish the admin entries that are left
      while (1) begin
        int pending;
        pending = 0;
        foreach (adm_list[i]) if (!adm_list[i].adm_popped) pending++;
        if (pending == 0) break;
        fw_pop(c);
        fw_complete(c);
      end
      // With +idle_rand, slow the path while the last commands retire, so that only
      // chunk ends keep the unit busy for a while
      if (idle_main_stream) begin
        path_bg_pct = 0;
        path_move_pct = 3;
      end
      wait_idle();
      if (idle_main_stream) begin
        // Leave chunk ends of retired commands on the path
        repeat ($urandom_range(4, 12)) path_wait.push_back(null);
        while (path_wait.size() + path_pi.size() + path_buf.size() + path_fill.size() > 0) begin
          @(posedge clk_i);
          if (io_outstanding == 0) stat_idle_path++;
        end
        $display("random: %0d cycles with chunk ends on the path and no command in flight", stat_idle_path);
        path_bg_pct = 30;
        path_move_pct = 60;
      end
      check_quiet();
    end

    $display("random: drain and clear in mid traffic");
    for (int i = 0; i < 200; i++) send(m.good_cmd($urandom_range(0, 4), $urandom_range(1, 128)));
    wait_cycles($urandom_range(300, 600));
    path_peak_clear = path_pi.size() + path_buf.size() + path_fill.size();
    drain_and_clear();
    wait_idle();
    check_quiet();
    for (int i = 0; i < 200; i++) send(m.good_cmd($urandom_range(0, 4), $urandom_range(1, 128)));
    wait_idle();
    check_quiet();

    $display("random: reset in mid traffic");
    for (int i = 0; i < 200; i++) send(m.good_cmd($urandom_range(0, 4), $urandom_range(1, 128)));
    wait_cycles($urandom_range(300, 600));
    // An entry offered in the first cycle after reset; the table is empty then
    c = m.good_cmd(ClsRead, 7);
    path_peak_reset = path_pi.size() + path_buf.size() + path_fill.size();
    do_reset(5, c);
    wait_sent();
    if (c.exp != m.st(SctGeneric, ScInvalidNs, 1)) fail("model kept the namespace table in reset");
    wait_idle();
    setup_ns();
    for (int i = 0; i < 300; i++) send(m.good_cmd($urandom_range(0, 4), $urandom_range(1, 128)));
    wait_idle();
    check_quiet();
    $display("random: %0d chunk ends on the path at the clear and %0d at the reset, path busy in %0d cycles",
             path_peak_clear, path_peak_reset, stat_path_busy);
    if (stat_path_busy == 0) fail("the path model never held a chunk end");
    if (idle_main_stream && stat_idle_path == 0) fail("no idle cycle with chunk ends on the path");
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    m = new;
    cycle = 0;
    tb_epoch = 0;
    rst_ni = 1'b0;
    clr_i = 1'b0;
    pm_ctl_i = '0;
    rb_req_i = '0;
    sqe_valid_i = '0;
    evt_valid_i = '0;
    tag_ret_valid_i = 1'b0;
    walk_job_ready_i = 1'b0;
    media_job_ready_i = 1'b0;
    media_room_i = '0;
    // Weighted classes on random SQs, or one class for every SQ in some runs
    arb_set_i = '{wrr: ($urandom_range(3) != 0), hpw: 8'($urandom_range(7)),
                  mpw: 8'($urandom_range(3)), lpw: 8'($urandom_range(1))};
    foreach (sq_prio_i[q]) sq_prio_i[q] = 2'($urandom_range(3));
    cpl_req_ready_i = 1'b0;
    drivers_on = 1'b1;
    model_reset(1'b0);
    $display("test %s, %s build", test_name, Cfg.pi_en ? "default" : "lean");
    repeat (5) @(negedge clk_i);
    rst_ni = 1'b1;
    wait_cycles(3);
    if (busy_o) fail("busy_o high after reset");
    setup_ns();
    case (test_name)
      "checks": test_checks();
      "tags": test_tags();
      "dispatch": test_dispatch();
      "retire": test_retire();
      "walk_order": test_walk_order();
      "fence": test_fence();
      "abort": test_abort();
      "mailbox": test_mailbox();
      "epoch": test_epoch();
      "drain": test_drain();
      "random": test_random();
      default: fail({"unknown test ", test_name});
    endcase
    $display("completions %0d, failed entries %0d, errors %0d, read walk jobs %0d", stat_cpl,
             stat_fail, stat_err, stat_c0);
    $display("aborts hit %0d miss %0d, transfers %0d, duplicate CIDs %0d", stat_abort_hit,
             stat_abort_miss, stat_xfer, m.stat_dup);
    $display("TEST PASSED");
    $finish;
  end

endmodule

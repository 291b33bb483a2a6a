// Entry checks and dispatch

module kh_cmdctx_entry
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter int unsigned SetW = 8,
    parameter int unsigned WayW = 2,
    localparam int unsigned NumNs = Cfg.namespaces
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clr_i,
    input kh_pm_ctl_t pm_ctl_i,

    // Fetched entries, one channel per kind
    input  kh_sqe_t [NumSqeKinds-1:0] sqe_i,
    input  logic    [NumSqeKinds-1:0] sqe_valid_i,
    output logic    [NumSqeKinds-1:0] sqe_ready_o,

    // Tags
    input  logic            io_tag_valid_i,
    input  logic [TagW-1:0] io_tag_i,
    output logic            io_tag_take_o,
    input  logic            adm_tag_valid_i,
    input  logic [TagW-1:0] adm_tag_i,
    output logic            adm_tag_take_o,

    // Namespace table and transfer limit
    input logic    [NumNs-1:0]       ns_valid_i,
    input logic    [NumNs-1:0][63:0] ns_size_i,
    input kh_fmt_t [NumNs-1:0]       ns_fmt_i,
    input logic    [      3:0]       mdts_i,

    // CID table
    output logic            lk_req_o,
    output logic [QidW-1:0] lk_sqid_o,
    output logic [CidW-1:0] lk_cid_o,
    input  logic [SetW-1:0] lk_set_i,
    input  logic            lk_gnt_i,
    output logic            lk_hold_o,
    output logic            lk_cap_o,
    output logic [QidW-1:0] cmp_sqid_o,
    output logic [CidW-1:0] cmp_cid_o,
    output logic [SetW-1:0] cmp_set_o,
    input  logic            cmp_dup_i,
    input  logic            cmp_free_i,
    input  logic [WayW-1:0] cmp_way_i,
    output logic            ins_pend_o,
    output logic            ins_busy_o,
    output logic            ins_commit_o,
    output logic [SetW-1:0] ins_set_o,
    output logic [WayW-1:0] ins_way_o,
    output logic [QidW-1:0] ins_sqid_o,
    output logic [CidW-1:0] ins_cid_o,
    output logic [TagW-1:0] ins_tag_o,

    // Context write
    output logic            ctx_wr_o,
    output logic [TagW-1:0] ctx_tag_o,
    output logic [QidW-1:0] ctx_sqid_o,
    output logic [QidW-1:0] ctx_cqid_o,
    output logic [CidW-1:0] ctx_cid_o,
    output logic [     7:0] ctx_opc_o,
    output logic            ctx_tracked_o,

    // Admin entry store and mailbox
    output logic            adm_wr_o,
    output logic [TagW-1:0] adm_wr_tag_o,
    output logic [SqeW-1:0] adm_wr_sqe_o,
    output logic            mbox_push_o,
    output logic [TagW-1:0] mbox_tag_o,
    output logic [QidW-1:0] mbox_sqid_o,
    input  logic            mbox_ready_i,

    // Dispatch
    output kh_media_job_t media_job_o,
    output logic          media_valid_o,
    output logic          media_read_o,
    output logic          media_single_o,
    output kh_walk_job_t  walk_job_o,
    output logic          walk_valid_o,
    output kh_cpl_req_t   fail_cpl_o,
    output logic          fail_valid_o,
    input  logic          fail_ready_i,

    // Per-tag state at commit
    output logic            st_commit_o,
    output logic [TagW-1:0] st_tag_o,
    output logic            st_io_o,
    output logic            st_read_o,
    output logic            st_no_host_o,

    output logic busy_o
);

  localparam int unsigned NsIdxW = (NumNs > 1) ? $clog2(NumNs) : 1;

  typedef enum logic [2:0] {
    CmdRead,
    CmdWrite,
    CmdFlush,
    CmdZeroes,
    CmdDsm,
    CmdBad
  } cmd_e;

  // First stage: the entry as taken
  typedef struct packed {
    logic [SqeW-1:0] sqe;
    logic [QidW-1:0] sqid;
    logic [QidW-1:0] cqid;
    logic [TagW-1:0] tag;
    logic            adm;
    logic [SetW-1:0] set;
  } s1_t;

  // Fields carried past the first stage
  typedef struct packed {
    logic [QidW-1:0]   sqid;
    logic [QidW-1:0]   cqid;
    logic [TagW-1:0]   tag;
    logic              adm;
    logic [SetW-1:0]   set;
    logic [CidW-1:0]   cid;
    logic [7:0]        opc;
    cmd_e              cmd;
    logic              bad_opc;
    logic              bad_fuse;
    logic              bad_psdt;
    logic              bad_ns;
    logic              bad_prinfo;
    logic              bad_prp;
    logic              sgl;
    logic [HaddrW-1:0] dptr1;
    logic [HaddrW-1:0] dptr2;
    logic [NsIdxW-1:0] ns;
    kh_fmt_t           fmt;
    logic [63:0]       nsze;
    logic [31:0]       slba_hi;
    logic [32:0]       lba_lo;
    logic [31:0]       slba_lo;
    logic [NlbW-1:0]   nlb;
    logic [NlbW:0]     blocks;
    logic              fua;
    logic              dealloc;
    logic              pract;
    logic [2:0]        prchk;
    logic              meta_host;
    logic [31:0]       ref_tag;
    logic [15:0]       app_tag;
    logic [15:0]       app_mask;
    logic [7:0]        dsm_nr;
  } s2_t;

  // Fields added in the second stage
  typedef struct packed {
    logic              dup;
    logic              free;
    logic [WayW-1:0]   way;
    logic [LenW-1:0]   host_len;
    logic [32:0]       lba_hi;
    logic              lo_ge;
    logic [ChunkW-1:0] num_chunks;
  } s3x_t;

  logic                        s1_valid_q;
  s1_t                         s1_q;
  logic                        s2_valid_q;
  s2_t                         s2_q;
  s2_t                         s2_d;
  logic                        s3_valid_q;
  s2_t                         s3_q;
  s3x_t                        s3x_q;
  s3x_t                        s3x_d;

  logic                        drain;
  logic                        adv;
  logic                        s3_go;
  logic                        can_load;
  logic                        held_moves;
  logic                        take_io;
  logic                        take_adm;
  logic                        load_s1;
  kh_sqe_t                     load_sqe;
  logic           [  TagW-1:0] load_tag;

  kh_sqe_fields_t              f1;
  cmd_e                        cmd1;
  logic                        data_cmd1;
  logic                        pi_cmd1;
  logic           [       2:0] ns_low1;
  logic           [NsIdxW-1:0] ns1;
  kh_fmt_t                     fmt1;
  logic                        sgl1;
  logic                        bad_psdt1;
  logic                        bad_prinfo1;
  logic                        pract1;
  logic           [       2:0] prchk1;
  logic           [      31:0] ref_tag1;
  logic           [      15:0] app_tag1;
  logic           [      15:0] app_mask1;
  logic                        meta_host1;
  kh_sqe_fields_t              load_fields;
  kh_status_t                  s3_status;
  logic                        s3_fail;
  logic                        s3_lba_bad;
  logic                        s3_mdts_bad;
  logic                        s3_ins;
  logic                        s3_early_fail;
  logic           [  LenW-1:0] mdts_bytes;

  assign drain = pm_ctl_i.drain;

  // Choose the kind of the next entry, admin first
  // Each kind is taken while a tag of its kind is free, whatever the other
  // kind waits for. The entries at sqe_i were taken at the unit's port before
  // the drain reached them, so they still go down the pipeline in a drain.
  assign can_load = adv && lk_gnt_i && !clr_i;
  assign take_adm = sqe_valid_i[SqeAdmin] && adm_tag_valid_i && can_load;
  assign take_io = sqe_valid_i[SqeIo] && io_tag_valid_i && can_load && !take_adm;
  assign load_s1 = take_adm || take_io;

  assign sqe_ready_o[SqeIo] = take_io;
  assign sqe_ready_o[SqeAdmin] = take_adm;
  assign io_tag_take_o = take_io;
  assign adm_tag_take_o = take_adm;
  assign load_sqe = take_adm ? sqe_i[SqeAdmin] : sqe_i[SqeIo];
  assign load_tag = take_adm ? adm_tag_i : io_tag_i;

  // Look up the CID table as the entry is taken
  assign lk_req_o = load_s1;
  assign lk_sqid_o = load_sqe.sqid;
  assign load_fields = kh_sqe_fields_t'(load_sqe.sqe);
  assign lk_cid_o = load_fields.cid;
  assign lk_hold_o = s1_valid_q && !adv;
  assign lk_cap_o = s1_valid_q && adv;

  // Store admin entries for firmware
  assign adm_wr_o = take_adm;
  assign adm_wr_tag_o = adm_tag_i;
  assign adm_wr_sqe_o = load_sqe.sqe;

  // Advance every stage together
  assign adv = !s3_valid_q || s3_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else if (clr_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else if (adv) begin
      s1_valid_q <= load_s1;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && load_s1) begin
      s1_q <= '{
          sqe: load_sqe.sqe,
          sqid: load_sqe.sqid,
          cqid: load_sqe.cqid,
          tag: load_tag,
          adm: take_adm,
          set: lk_set_i
      };
    end
    if (adv && s1_valid_q) begin
      s2_q <= s2_d;
    end
    if (adv && s2_valid_q) begin
      s3_q  <= s2_q;
      s3x_q <= s3x_d;
    end
  end

  // Decode and check fields
  assign f1 = kh_sqe_fields_t'(s1_q.sqe);

  // Opcode
  always_comb begin
    case (f1.opc)
      OpcRead: cmd1 = CmdRead;
      OpcWrite: cmd1 = CmdWrite;
      OpcFlush: cmd1 = CmdFlush;
      OpcWriteZeroes: cmd1 = CmdZeroes;
      OpcDsm: cmd1 = CmdDsm;
      default: cmd1 = CmdBad;
    endcase
  end

  assign data_cmd1 = (cmd1 == CmdRead) || (cmd1 == CmdWrite) || (cmd1 == CmdDsm);
  assign pi_cmd1 = (cmd1 == CmdRead) || (cmd1 == CmdWrite) || (cmd1 == CmdZeroes);

  // Namespace
  assign ns_low1 = f1.nsid[2:0] - 3'd1;
  assign ns1 = NsIdxW'(ns_low1);
  assign fmt1 = ns_fmt_i[ns1];

  // Data pointer type
  if (Cfg.sgl_en) begin : g_sgl
    assign sgl1 = (f1.psdt == 2'b01) || (f1.psdt == 2'b10);
    assign bad_psdt1 = (f1.psdt == 2'b11);
  end else begin : g_no_sgl
    assign sgl1 = 1'b0;
    assign bad_psdt1 = (f1.psdt != 2'b00);
  end

  // Protection information from PRINFO, EILBRT, ELBAT and ELBATM
  if (Cfg.pi_en) begin : g_pi
    assign bad_prinfo1 = pi_cmd1 && (f1.cdw12[28:26] != '0) && (fmt1.pi_type == 2'd0);
    assign pract1 = pi_cmd1 && f1.cdw12[29] && (fmt1.pi_type != 2'd0);
    assign prchk1 = pi_cmd1 ? f1.cdw12[28:26] : '0;
    assign ref_tag1 = pi_cmd1 ? f1.cdw14 : '0;
    assign app_tag1 = pi_cmd1 ? f1.cdw15[15:0] : '0;
    assign app_mask1 = pi_cmd1 ? f1.cdw15[31:16] : '0;
    assign meta_host1 = fmt1.ms8 && !pract1;
  end else begin : g_no_pi
    assign bad_prinfo1 = pi_cmd1 && (f1.cdw12[29:26] != '0);
    assign pract1 = 1'b0;
    assign prchk1 = '0;
    assign ref_tag1 = '0;
    assign app_tag1 = '0;
    assign app_mask1 = '0;
    assign meta_host1 = 1'b0;
  end

  always_comb begin
    logic [NlbW-1:0] nlb;

    s2_d.sqid = s1_q.sqid;
    s2_d.cqid = s1_q.cqid;
    s2_d.tag = s1_q.tag;
    s2_d.adm = s1_q.adm;
    s2_d.set = s1_q.set;
    s2_d.cid = f1.cid;
    s2_d.opc = f1.opc;
    s2_d.cmd = cmd1;
    s2_d.bad_opc = (cmd1 == CmdBad);

    // Fused operation and data pointers
    s2_d.bad_fuse = (f1.fuse != 2'b00);
    s2_d.bad_psdt = bad_psdt1;
    s2_d.sgl = sgl1;
    s2_d.bad_prp = data_cmd1 && (f1.psdt == 2'b00) && (f1.dptr1[1:0] != 2'b00);
    s2_d.dptr1 = f1.dptr1;
    s2_d.dptr2 = f1.dptr2;

    // Namespace
    s2_d.ns = ns1;
    s2_d.bad_ns = (f1.nsid == '0) || (f1.nsid > 32'(NumNs)) || !ns_valid_i[ns1];
    s2_d.fmt = fmt1;
    s2_d.nsze = ns_size_i[ns1];

    // Range arithmetic, low half first
    nlb = f1.cdw12[NlbW-1:0];
    s2_d.nlb = nlb;
    s2_d.blocks = {1'b0, nlb} + 1'b1;
    s2_d.slba_lo = f1.cdw10;
    s2_d.slba_hi = f1.cdw11;
    s2_d.lba_lo = {1'b0, f1.cdw10} + 33'(nlb);
    s2_d.fua = pi_cmd1 && f1.cdw12[30];
    s2_d.dsm_nr = f1.cdw10[7:0];
    s2_d.dealloc = ((cmd1 == CmdDsm) && f1.cdw11[2]) || ((cmd1 == CmdZeroes) && f1.cdw12[25]);

    // Protection information
    s2_d.bad_prinfo = bad_prinfo1;
    s2_d.pract = pract1;
    s2_d.prchk = prchk1;
    s2_d.ref_tag = ref_tag1;
    s2_d.app_tag = app_tag1;
    s2_d.app_mask = app_mask1;
    s2_d.meta_host = meta_host1;
  end

  // Compare the entry against the CID table
  assign cmp_sqid_o = s2_q.sqid;
  assign cmp_cid_o  = s2_q.cid;
  assign cmp_set_o  = s2_q.set;

  // Host length, chunk count and the high half of the range
  always_comb begin
    logic [LenW-1:0] data_len;
    logic [LenW-1:0] meta_len;
    s3x_d.dup  = cmp_dup_i;
    s3x_d.free = cmp_free_i;
    s3x_d.way  = cmp_way_i;
    data_len   = s2_q.fmt.lbads_4k ? (LenW'(s2_q.blocks) << 12) : (LenW'(s2_q.blocks) << 9);
    meta_len   = s2_q.meta_host ? (LenW'(s2_q.blocks) << 3) : '0;
    if (s2_q.cmd == CmdDsm) begin
      s3x_d.host_len = (LenW'(s2_q.dsm_nr) + 1'b1) << 4;
    end else begin
      s3x_d.host_len = data_len + meta_len;
    end
    s3x_d.lba_hi = {1'b0, s2_q.slba_hi} + 33'(s2_q.lba_lo[32]);
    s3x_d.lo_ge  = (s2_q.lba_lo[31:0] >= s2_q.nsze[31:0]);
    if (s2_q.cmd == CmdDsm) begin
      s3x_d.num_chunks = ChunkW'(1);
    end else if (s2_q.cmd == CmdFlush || s2_q.cmd == CmdZeroes) begin
      s3x_d.num_chunks = '0;
    end else if (s2_q.fmt.lbads_4k) begin
      s3x_d.num_chunks = ChunkW'(s2_q.blocks);
    end else begin
      s3x_d.num_chunks = ChunkW'(s2_q.nlb >> 3) + 1'b1;
    end
  end

  // Final checks and status
  assign mdts_bytes = LenW'(32'h1000) << mdts_i;

  always_comb begin
    logic lba_cmd;
    lba_cmd = (s3_q.cmd == CmdRead) || (s3_q.cmd == CmdWrite) || (s3_q.cmd == CmdZeroes);
    s3_lba_bad = lba_cmd && (s3x_q.lba_hi[32] || (s3x_q.lba_hi[31:0] > s3_q.nsze[63:32]) ||
                             (s3x_q.lba_hi[31:0] == s3_q.nsze[63:32] && s3x_q.lo_ge));
    s3_mdts_bad = ((s3_q.cmd == CmdRead) || (s3_q.cmd == CmdWrite)) &&
        (s3x_q.host_len > mdts_bytes);

    s3_status = '{dnr: 1'b1, more: 1'b0, crd: 2'b00, sct: SctGeneric, sc: ScSuccess};
    if (s3_q.adm) begin
      if (s3x_q.dup) begin
        s3_status.sc = ScCidConflict;
      end
    end else if (drain) begin
      s3_status.dnr = 1'b0;
      s3_status.sc  = ScAbortSqDeletion;
    end else if (s3_q.bad_opc) begin
      s3_status.sc = ScInvalidOpcode;
    end else if (s3_q.bad_fuse || s3_q.bad_psdt) begin
      s3_status.sc = ScInvalidField;
    end else if (s3_q.bad_ns) begin
      s3_status.sc = ScInvalidNs;
    end else if (s3_q.bad_prinfo) begin
      s3_status.sc = ScInvalidField;
    end else if (s3_q.bad_prp) begin
      s3_status.sc = ScPrpOffsetInvalid;
    end else if (s3x_q.dup) begin
      s3_status.sc = ScCidConflict;
    end else if (s3_lba_bad) begin
      s3_status.sc = ScLbaOutOfRange;
    end else if (s3_mdts_bad) begin
      s3_status.sc = ScInvalidField;
    end
    s3_fail = (s3_status.sc != ScSuccess);
    if (!s3_fail) begin
      s3_status = StatusOk;
    end
  end

  // Insert every entry that passed, if its set has a free way
  assign s3_ins = s3_valid_q && !s3_fail && s3x_q.free;

  // The commit waits only for the failure and mailbox queues, so its enable does
  // not depend on the compares of this stage. Media and walk jobs are parked by
  // tag and always have room. Only an admin entry waits for the mailbox: an I/O
  // entry held by a full mailbox would hold the CID port for its lookup, and
  // an abort that firmware waits for before it pops the mailbox would never
  // get the port.
  assign s3_go = fail_ready_i && (mbox_ready_i || !s3_q.adm);

  // Hold the CID port for an insert that the early checks allow
  assign s3_early_fail = s3_q.adm ? s3x_q.dup :
      (drain || s3_q.bad_opc || s3_q.bad_fuse || s3_q.bad_psdt || s3_q.bad_ns ||
       s3_q.bad_prinfo || s3_q.bad_prp || s3x_q.dup);
  assign ins_busy_o = s3_valid_q && s3x_q.free && !s3_early_fail && s3_go;

  assign ins_pend_o = s3_ins;
  assign ins_commit_o = s3_ins && s3_go;
  assign ins_set_o = s3_q.set;
  assign ins_way_o = s3x_q.way;
  assign ins_sqid_o = s3_q.sqid;
  assign ins_cid_o = s3_q.cid;
  assign ins_tag_o = s3_q.tag;

  // Context of every committed entry
  assign ctx_wr_o = s3_valid_q && s3_go;
  assign ctx_tag_o = s3_q.tag;
  assign ctx_sqid_o = s3_q.sqid;
  assign ctx_cqid_o = s3_q.cqid;
  assign ctx_cid_o = s3_q.cid;
  assign ctx_opc_o = s3_q.opc;
  assign ctx_tracked_o = s3_ins;

  // Every push below happens only in the commit cycle
  // Failed entries complete at once
  assign fail_valid_o = s3_valid_q && s3_go && s3_fail;
  assign fail_cpl_o = '{
          tag: s3_q.tag,
          sqid: s3_q.sqid,
          cqid: s3_q.cqid,
          cid: s3_q.cid,
          status: s3_status,
          dw0: '0
      };

  // Admin entries go to the mailbox
  assign mbox_push_o = s3_valid_q && s3_go && !s3_fail && s3_q.adm;
  assign mbox_tag_o = s3_q.tag;
  assign mbox_sqid_o = s3_q.sqid;

  // Media job for every I/O command that passed
  assign media_valid_o = s3_valid_q && s3_go && !s3_fail && !s3_q.adm;
  assign media_read_o = (s3_q.cmd == CmdRead);
  assign media_single_o = (s3_q.cmd == CmdFlush) || (s3_q.cmd == CmdZeroes);
  always_comb begin
    media_job_o = '{
        tag: s3_q.tag,
        opcode: s3_q.opc,
        ns: NsW'(s3_q.ns),
        slba: {s3_q.slba_hi, s3_q.slba_lo},
        nlb: s3_q.nlb,
        fmt: s3_q.fmt,
        fua: s3_q.fua,
        dealloc: s3_q.dealloc,
        pract: s3_q.pract,
        ref_tag: s3_q.ref_tag,
        app_tag: s3_q.app_tag,
        app_mask: s3_q.app_mask,
        slot: '0,
        num_chunks: s3x_q.num_chunks
    };
    if (s3_q.cmd == CmdDsm) begin
      media_job_o.slba  = '0;
      media_job_o.nlb   = NlbW'(s3_q.dsm_nr);
      media_job_o.fmt   = '0;
      media_job_o.pract = 1'b0;
    end
  end

  // Walk job of every command with a host phase, stored until it may start
  assign walk_valid_o = s3_valid_q && s3_go && !s3_fail && !s3_q.adm &&
      (s3_q.cmd == CmdRead || s3_q.cmd == CmdWrite || s3_q.cmd == CmdDsm);

  always_comb begin
    walk_job_o = '{
        tag: s3_q.tag,
        to_host: (s3_q.cmd == CmdRead),
        sgl: s3_q.sgl,
        dptr1: s3_q.dptr1,
        dptr2: s3_q.dptr2,
        host_len: s3x_q.host_len,
        fmt: s3_q.fmt,
        pract: s3_q.pract,
        prchk: s3_q.prchk,
        ref_tag: s3_q.ref_tag,
        app_tag: s3_q.app_tag,
        app_mask: s3_q.app_mask,
        fw_slot: 1'b0,
        slot: '0,
        num_chunks: s3x_q.num_chunks
    };
    if (s3_q.cmd == CmdDsm) begin
      walk_job_o.fmt   = '0;
      walk_job_o.pract = 1'b0;
      walk_job_o.prchk = '0;
    end
  end

  // Per-tag state of the committed command
  assign st_commit_o = s3_valid_q && s3_go;
  assign st_tag_o = s3_q.tag;
  assign st_io_o = !s3_fail && !s3_q.adm;
  assign st_read_o = (s3_q.cmd == CmdRead);
  assign st_no_host_o = (s3_q.cmd == CmdFlush) || (s3_q.cmd == CmdZeroes);

  // An entry that waits for a tag is left out, because the tag return wakes
  // the unit
  assign held_moves = (sqe_valid_i[SqeAdmin] && adm_tag_valid_i) ||
      (sqe_valid_i[SqeIo] && io_tag_valid_i);
  assign busy_o = s1_valid_q || s2_valid_q || s3_valid_q || held_moves;

  // Sink fields that the checks do not use
  logic unused_fields;
  assign unused_fields = ^{pm_ctl_i.stop_fetch, pm_ctl_i.flr, pm_ctl_i.quiesced, load_fields,
                           f1.mptr, f1.cdw2, f1.cdw3, f1.cdw13, f1.cdw14, f1.cdw15, f1.rsvd0,
                           s3_q.nsze[31:0],
                           s3_q.bad_opc, s3_q.lba_lo, s3_q.meta_host, s3_q.blocks, load_sqe.sqid,
                           load_sqe.cqid, load_sqe.sq_pos, sqe_i[SqeIo].sq_pos,
                           sqe_i[SqeAdmin].sq_pos};

`ifndef SYNTHESIS
  // Outputs are pushed only from a committing stage into queues with room
  assert property (@(posedge clk_i) disable iff (!rst_ni) media_valid_o |-> s3_valid_q && s3_go);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_valid_o |-> fail_ready_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) mbox_push_o |-> mbox_ready_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_valid_o |-> media_valid_o);

  // A taken entry has a tag of its kind and comes from its own channel
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_io |-> io_tag_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_adm |-> adm_tag_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_io && take_adm));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sqe_valid_i[SqeAdmin] |-> sqe_i[SqeAdmin].sqid == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sqe_valid_i[SqeIo] |-> sqe_i[SqeIo].sqid != '0);

  // An entry with a tag of its kind free waits only for the pipeline, never for
  // an entry of the other kind that has no tag
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sqe_valid_i[SqeAdmin] && adm_tag_valid_i && can_load |-> take_adm);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sqe_valid_i[SqeIo] && io_tag_valid_i && can_load && !(sqe_valid_i[SqeAdmin] && adm_tag_valid_i)
    |-> take_io);

  // The lookup always has the port when an entry is taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_s1 |-> lk_gnt_i);

  // Admin entries carry admin tags
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q |-> (s3_q.adm == (32'(s3_q.tag) < Cfg.admin_tags)));

  // Entries held by the sender until taken
  for (genvar k = 0; k < NumSqeKinds; k++) begin : g_sqe_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      sqe_valid_i[k] && !sqe_ready_o[k] |=> sqe_valid_i[k] && $stable(
        sqe_i[k]
    ));
  end
`endif

endmodule

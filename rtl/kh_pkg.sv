// Khanka-NVMe package

package kh_pkg;

  // --------------------------------------------------------------------------
  // Fixed field widths
  // --------------------------------------------------------------------------

  // Queues and tags
  localparam int unsigned MaxQueues = 129;
  localparam int unsigned QidW = 8;
  localparam int unsigned QptrW = 16;
  localparam int unsigned MaxTags = 512;
  localparam int unsigned TagW = 9;
  localparam int unsigned CidW = 16;
  localparam int unsigned MaxFetchSlots = 16;
  localparam int unsigned FetchSlotW = 4;
  localparam int unsigned SqeW = 512;

  // Data path
  localparam int unsigned MaxWalkers = 4;
  localparam int unsigned WalkerW = 2;
  localparam int unsigned MaxRdTags = 64;
  localparam int unsigned RdTagW = 6;
  localparam int unsigned MaxWrBursts = 64;
  localparam int unsigned WrBurstW = 6;
  localparam int unsigned BeatW = 256;
  localparam int unsigned BeatBytes = 32;
  localparam int unsigned BeatBytesW = 6;
  localparam int unsigned ChunkW = 16;
  localparam int unsigned ChunkBytesW = 13;
  localparam int unsigned LenW = 32;

  // Host addresses are a page frame and a page offset
  localparam int unsigned HaddrW = 64;
  localparam int unsigned PageOffW = 12;
  localparam int unsigned PfnW = HaddrW - PageOffW;
  localparam int unsigned PageBytes = 4096;

  // Buffer
  localparam int unsigned MaxSlots = 128;
  localparam int unsigned SlotW = 7;
  localparam int unsigned MaxBanks = 32;
  localparam int unsigned BankRows = 512;
  localparam int unsigned BankRowW = 9;
  localparam int unsigned BeatsPerSlot = 128;
  localparam int unsigned MetaBytesPerSlot = 64;

  // Namespaces, vectors, LBAs
  localparam int unsigned MaxNs = 8;
  localparam int unsigned NsW = 3;
  localparam int unsigned MaxVectors = 129;
  localparam int unsigned VecW = 8;
  localparam int unsigned LbaW = 64;
  localparam int unsigned NlbW = 16;
  localparam int unsigned StampW = 16;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  typedef struct packed {
    int unsigned num_queues;
    int unsigned num_tags;
    int unsigned admin_tags;
    int unsigned fetch_slots;
    int unsigned fetch_max;
    int unsigned walkers;
    int unsigned rd_tags;
    int unsigned rd_tags_per_walker;
    int unsigned wr_bursts;
    int unsigned banks;
    int unsigned bank_rows;
    int unsigned slots;
    int unsigned rd_slot_cap;
    int unsigned wr_slot_cap;
    int unsigned fw_slot_cap;
    int unsigned walker_reserve;
    int unsigned rd_lookahead;
    int unsigned vectors;
    int unsigned namespaces;
    int unsigned mdts_default;
    int unsigned cpl_merge;
    int unsigned port_queue;
    bit pi_en;
    bit sgl_en;
  } kh_cfg_t;

  // Size the buffer from its banks and rows. The slot caps and the walker
  // reserve follow the slot count, so that commands without a walker can
  // never hold every slot. The rule holds from 16 slots with 4 walkers up.
  function automatic kh_cfg_t kh_buffer_cfg(kh_cfg_t cfg);
    kh_cfg_t c;
    c = cfg;
    c.slots = cfg.banks * cfg.bank_rows / BeatsPerSlot;
    c.rd_slot_cap = c.slots - c.slots / 4;
    c.wr_slot_cap = c.slots - c.slots / 4;
    c.fw_slot_cap = (c.slots / 32 > 2) ? c.slots / 32 : 2;
    c.walker_reserve = (c.slots / 16 > cfg.walkers) ? c.slots / 16 : cfg.walkers;
    return c;
  endfunction

  localparam kh_cfg_t KhCfgDefaultBase = '{
      num_queues: 129,
      num_tags: 512,
      admin_tags: 8,
      fetch_slots: 16,
      fetch_max: 8,
      walkers: 4,
      rd_tags: 64,
      rd_tags_per_walker: 2,
      wr_bursts: 64,
      banks: 32,
      bank_rows: 512,
      rd_lookahead: 8,
      vectors: 129,
      namespaces: 8,
      mdts_default: 7,
      cpl_merge: 8,
      port_queue: 4,
      pi_en: 1'b1,
      sgl_en: 1'b1,
      default: 0
  };
  localparam kh_cfg_t KhCfgDefault = kh_buffer_cfg(KhCfgDefaultBase);

  localparam kh_cfg_t KhCfgLeanBase = '{
      num_queues: 129,
      num_tags: 512,
      admin_tags: 8,
      fetch_slots: 16,
      fetch_max: 8,
      walkers: 4,
      rd_tags: 64,
      rd_tags_per_walker: 2,
      wr_bursts: 64,
      banks: 32,
      bank_rows: 512,
      rd_lookahead: 8,
      vectors: 129,
      namespaces: 8,
      mdts_default: 7,
      cpl_merge: 8,
      port_queue: 4,
      pi_en: 1'b0,
      sgl_en: 1'b0,
      default: 0
  };
  localparam kh_cfg_t KhCfgLean = kh_buffer_cfg(KhCfgLeanBase);

  // Layout size only: the same logic with few queues, tags, slots and
  // vectors, so that each unit can be placed and routed in one run. The
  // buffer is 8 banks of 256 rows, one fakeram7_256x256 per bank, for 16
  // slots. PI and SGL follow the build.
  localparam kh_cfg_t KhCfgSmallBase = '{
      num_queues: 5,
      num_tags: 32,
      admin_tags: 8,
      fetch_slots: 4,
      fetch_max: 8,
      walkers: 4,
      rd_tags: 8,
      rd_tags_per_walker: 2,
      wr_bursts: 8,
      banks: 8,
      bank_rows: 256,
      rd_lookahead: 2,
      vectors: 5,
      namespaces: 2,
      mdts_default: 7,
      cpl_merge: 8,
      port_queue: 4,
`ifdef KH_LEAN_BUILD
      pi_en: 1'b0,
      sgl_en: 1'b0,
`else
      pi_en: 1'b1,
      sgl_en: 1'b1,
`endif
      default: 0
  };
  localparam kh_cfg_t KhCfgSmall = kh_buffer_cfg(KhCfgSmallBase);

`ifdef KH_SMALL_BUILD
  localparam kh_cfg_t KhCfg = KhCfgSmall;
`elsif KH_LEAN_BUILD
  localparam kh_cfg_t KhCfg = KhCfgLean;
`else
  localparam kh_cfg_t KhCfg = KhCfgDefault;
`endif

  // --------------------------------------------------------------------------
  // NVMe constants
  // --------------------------------------------------------------------------

  // I/O command opcodes
  localparam logic [7:0] OpcFlush = 8'h00;
  localparam logic [7:0] OpcWrite = 8'h01;
  localparam logic [7:0] OpcRead = 8'h02;
  localparam logic [7:0] OpcWriteZeroes = 8'h08;
  localparam logic [7:0] OpcDsm = 8'h09;

  // Admin opcodes seen by hardware
  localparam logic [7:0] OpcAdmDeleteSq = 8'h00;
  localparam logic [7:0] OpcAdmCreateSq = 8'h01;
  localparam logic [7:0] OpcAdmDeleteCq = 8'h04;
  localparam logic [7:0] OpcAdmCreateCq = 8'h05;
  localparam logic [7:0] OpcAdmIdentify = 8'h06;
  localparam logic [7:0] OpcAdmAbort = 8'h08;
  localparam logic [7:0] OpcAdmSetFeatures = 8'h09;
  localparam logic [7:0] OpcAdmGetFeatures = 8'h0a;
  localparam logic [7:0] OpcAdmAsyncEvent = 8'h0c;

  // Status code types
  localparam logic [2:0] SctGeneric = 3'h0;
  localparam logic [2:0] SctCmdSpecific = 3'h1;
  localparam logic [2:0] SctMedia = 3'h2;

  // Generic status codes
  localparam logic [7:0] ScSuccess = 8'h00;
  localparam logic [7:0] ScInvalidOpcode = 8'h01;
  localparam logic [7:0] ScInvalidField = 8'h02;
  localparam logic [7:0] ScCidConflict = 8'h03;
  localparam logic [7:0] ScDataXferError = 8'h04;
  localparam logic [7:0] ScInternalError = 8'h06;
  localparam logic [7:0] ScAbortRequested = 8'h07;
  localparam logic [7:0] ScAbortSqDeletion = 8'h08;
  localparam logic [7:0] ScInvalidNs = 8'h0b;
  localparam logic [7:0] ScCmdSeqError = 8'h0c;
  localparam logic [7:0] ScSglSegInvalid = 8'h0d;
  localparam logic [7:0] ScSglCountInvalid = 8'h0e;
  localparam logic [7:0] ScSglDataLenInvalid = 8'h0f;
  localparam logic [7:0] ScSglMetaLenInvalid = 8'h10;
  localparam logic [7:0] ScSglTypeInvalid = 8'h11;
  localparam logic [7:0] ScPrpOffsetInvalid = 8'h13;
  localparam logic [7:0] ScSglOffsetInvalid = 8'h16;
  localparam logic [7:0] ScLbaOutOfRange = 8'h80;

  // Media and data integrity status codes
  localparam logic [7:0] ScWriteFault = 8'h80;
  localparam logic [7:0] ScUnrecoveredRead = 8'h81;
  localparam logic [7:0] ScGuardCheck = 8'h82;
  localparam logic [7:0] ScAppTagCheck = 8'h83;
  localparam logic [7:0] ScRefTagCheck = 8'h84;
  localparam logic [7:0] ScAccessDenied = 8'h86;
  localparam logic [7:0] ScDeallocated = 8'h87;

  // SGL descriptor types
  localparam logic [3:0] SglDataBlock = 4'h0;
  localparam logic [3:0] SglBitBucket = 4'h1;
  localparam logic [3:0] SglSegment = 4'h2;
  localparam logic [3:0] SglLastSegment = 4'h3;

  // T10-DIF guard polynomial
  localparam logic [15:0] CrcT10DifPoly = 16'h8bb7;

  // Completion status as carried in CQE DW3[31:17]
  typedef struct packed {
    logic dnr;
    logic more;
    logic [1:0] crd;
    logic [2:0] sct;
    logic [7:0] sc;
  } kh_status_t;

  localparam kh_status_t StatusOk = '0;

  // Submission entry fields
  typedef struct packed {
    logic [31:0] cdw15;
    logic [31:0] cdw14;
    logic [31:0] cdw13;
    logic [31:0] cdw12;
    logic [31:0] cdw11;
    logic [31:0] cdw10;
    logic [63:0] dptr2;
    logic [63:0] dptr1;
    logic [63:0] mptr;
    logic [31:0] cdw3;
    logic [31:0] cdw2;
    logic [31:0] nsid;
    logic [15:0] cid;
    logic [1:0] psdt;
    logic [3:0] rsvd0;
    logic [1:0] fuse;
    logic [7:0] opc;
  } kh_sqe_fields_t;

  // Completion entry
  typedef struct packed {
    kh_status_t status;
    logic phase;
    logic [15:0] cid;
    logic [15:0] sqid;
    logic [15:0] sqhd;
    logic [31:0] dw1;
    logic [31:0] dw0;
  } kh_cqe_t;

  // --------------------------------------------------------------------------
  // AXI4
  // --------------------------------------------------------------------------

  localparam int unsigned HostIdW = 8;
  localparam logic [1:0] RdIdDmard = 2'b00;
  localparam logic [1:0] RdIdFetch = 2'b01;
  localparam logic [1:0] RdIdList = 2'b10;

  typedef struct packed {
    logic [HostIdW-1:0] id;
    logic [HaddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } axi_ax_t;

  typedef struct packed {
    logic [BeatW-1:0] data;
    logic [BeatBytes-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [HostIdW-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [HostIdW-1:0] id;
    logic [BeatW-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  // Host master channels, one pair per client and one at the port
  typedef struct packed {
    axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } axi_rd_req_t;

  typedef struct packed {
    logic ar_ready;
    axi_r_t r;
    logic r_valid;
  } axi_rd_rsp_t;

  typedef struct packed {
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;
  } axi_wr_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    axi_b_t b;
    logic b_valid;
  } axi_wr_rsp_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // BAR0 slave (64-bit data)
  localparam int unsigned BarIdW = 8;
  localparam int unsigned BarAddrW = 16;

  typedef struct packed {
    logic [BarIdW-1:0] id;
    logic [BarAddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } bar_ax_t;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0] strb;
    logic last;
  } bar_w_t;

  typedef struct packed {
    logic [BarIdW-1:0] id;
    logic [1:0] resp;
  } bar_b_t;

  typedef struct packed {
    logic [BarIdW-1:0] id;
    logic [63:0] data;
    logic [1:0] resp;
    logic last;
  } bar_r_t;

  typedef struct packed {
    bar_ax_t aw;
    logic aw_valid;
    bar_w_t w;
    logic w_valid;
    logic b_ready;
    bar_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } bar_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    bar_b_t b;
    logic b_valid;
    logic ar_ready;
    bar_r_t r;
    logic r_valid;
  } bar_rsp_t;

  // Buffer slave for the back-end DMA (256-bit data)
  localparam int unsigned BsIdW = 6;
  localparam int unsigned BsAddrW = 20;
  localparam logic [BsAddrW-1:0] BsMetaBase = 20'h80000;
  localparam logic [BsAddrW-1:0] BsMetaEnd = 20'h81fff;

  typedef struct packed {
    logic [BsIdW-1:0] id;
    logic [BsAddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } bs_ax_t;

  typedef struct packed {
    logic [BeatW-1:0] data;
    logic [BeatBytes-1:0] strb;
    logic last;
  } bs_w_t;

  typedef struct packed {
    logic [BsIdW-1:0] id;
    logic [1:0] resp;
  } bs_b_t;

  typedef struct packed {
    logic [BsIdW-1:0] id;
    logic [BeatW-1:0] data;
    logic [1:0] resp;
    logic last;
  } bs_r_t;

  typedef struct packed {
    bs_ax_t aw;
    logic aw_valid;
    bs_w_t w;
    logic w_valid;
    logic b_ready;
    bs_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } bs_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    bs_b_t b;
    logic b_valid;
    logic ar_ready;
    bs_r_t r;
    logic r_valid;
  } bs_rsp_t;

  // --------------------------------------------------------------------------
  // APB4 and the internal register bus
  // --------------------------------------------------------------------------

  localparam int unsigned ApbAddrW = 16;

  typedef struct packed {
    logic [ApbAddrW-1:0] paddr;
    logic psel;
    logic penable;
    logic pwrite;
    logic [31:0] pwdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;
  } apb_req_t;

  typedef struct packed {
    logic pready;
    logic [31:0] prdata;
    logic pslverr;
  } apb_rsp_t;

  // Firmware windows on APB, 4 KiB each
  localparam logic [3:0] ApbWinRegs = 4'h0;
  localparam logic [3:0] ApbWinCmdctx = 4'h1;
  localparam logic [3:0] ApbWinSqarb = 4'h2;
  localparam logic [3:0] ApbWinBuf = 4'h3;
  localparam logic [3:0] ApbWinMedia = 4'h4;
  localparam logic [3:0] ApbWinCpl = 4'h5;
  localparam logic [3:0] ApbWinIrq = 4'h6;
  localparam logic [3:0] ApbWinPm = 4'h7;

  // BAR0 map
  localparam logic [BarAddrW-1:0] BarDoorbellBase = 16'h1000;
  localparam logic [BarAddrW-1:0] BarMsixTableBase = 16'h2000;
  localparam logic [BarAddrW-1:0] BarMsixPbaBase = 16'h3000;

  // Register bus from kh_regs into a unit's window. The unit answers each
  // accepted request with exactly one rsp.rvalid pulse, in order.
  typedef struct packed {
    logic valid;
    logic write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0] wstrb;
  } kh_rb_req_t;

  typedef struct packed {
    logic ready;
    logic rvalid;
    logic [31:0] rdata;
    logic err;
  } kh_rb_rsp_t;

  // MSI-X table window from BAR0 into kh_irq (64-bit)
  typedef struct packed {
    logic valid;
    logic write;
    logic [11:0] addr;
    logic [63:0] wdata;
    logic [7:0] wstrb;
    logic pba;
  } kh_msix_req_t;

  typedef struct packed {
    logic ready;
    logic rvalid;
    logic [63:0] rdata;
  } kh_msix_rsp_t;

  // MSI-X message port
  typedef struct packed {
    logic [63:0] addr;
    logic [31:0] data;
    logic [VecW-1:0] vector;
  } kh_msix_msg_t;

  // --------------------------------------------------------------------------
  // Media streams (128-bit AXI4-Stream)
  // --------------------------------------------------------------------------

  localparam int unsigned MediaW = 128;

  // Request flags
  typedef struct packed {
    logic [3:0] rsvd;
    logic pi_check;
    logic last_chunk;
    logic dealloc;
    logic fua;
  } kh_media_flags_t;

  // Two-beat request descriptor, beat 0 first
  typedef struct packed {
    logic [31:0] rsvd1;
    logic [15:0] app_mask;
    logic [15:0] app_tag;
    logic [31:0] ref_tag;
    logic [31:0] nblocks;
    logic [63:0] lba;
    logic [7:0] ns;
    logic [7:0] slot;
    logic [15:0] chunk;
    logic [15:0] tag;
    kh_media_flags_t flags;
    logic [7:0] opcode;
  } kh_media_req_t;

  // Back-end status codes
  typedef enum logic [7:0] {
    MediaOk = 8'h00,
    MediaWriteFault = 8'h01,
    MediaUnrecoveredRead = 8'h02,
    MediaDeallocated = 8'h03,
    MediaAccessDenied = 8'h04,
    MediaInternal = 8'h05
  } kh_media_code_e;

  // One-beat status
  typedef struct packed {
    logic [79:0] rsvd;
    kh_media_code_e code;
    logic [7:0] slot;
    logic [15:0] chunk;
    logic [15:0] tag;
  } kh_media_sts_t;

  // --------------------------------------------------------------------------
  // Channels between units
  // --------------------------------------------------------------------------

  // Unit index for clock enables, busy and wake
  typedef enum logic [3:0] {
    UnitSqarb = 4'd0,
    UnitCmdctx = 4'd1,
    UnitPtrwalk = 4'd2,
    UnitDmard = 4'd3,
    UnitDmawr = 4'd4,
    UnitBuf = 4'd5,
    UnitPi = 4'd6,
    UnitMedia = 4'd7,
    UnitCpl = 4'd8,
    UnitIrq = 4'd9
  } kh_unit_e;

  localparam int unsigned NumGated = 10;

  // Namespace format
  typedef struct packed {
    logic lbads_4k;
    logic ms8;
    logic [1:0] pi_type;
    logic pi_first;
  } kh_fmt_t;

  // Queue create and delete, from kh_regs to kh_sqarb (SQ) and kh_cpl (CQ)
  typedef struct packed {
    logic create;
    logic [QidW-1:0] qid;
    logic [PfnW-1:0] base_pfn;
    logic [QptrW-1:0] qsize;
    logic [QidW-1:0] cqid;
    logic [VecW-1:0] vector;
    logic ien;
    logic [1:0] prio;
  } kh_qcfg_t;

  // Pointer file head write from kh_sqarb and reserved tail write from kh_cpl
  typedef struct packed {
    logic valid;
    logic [QidW-1:0] qid;
    logic [QptrW-1:0] ptr;
  } kh_ptr_wr_t;

  // Arbitration settings, from kh_sqarb to kh_cmdctx
  typedef struct packed {
    logic wrr;
    logic [7:0] hpw;
    logic [7:0] mpw;
    logic [7:0] lpw;
  } kh_arb_set_t;

  // Fetched submission entry, from kh_sqarb to kh_cmdctx
  typedef struct packed {
    logic [SqeW-1:0] sqe;
    logic [QidW-1:0] sqid;
    logic [QidW-1:0] cqid;
    logic [QptrW-1:0] sq_pos;
  } kh_sqe_t;

  // Entry channels from kh_sqarb to kh_cmdctx, one per kind
  typedef enum logic {
    SqeIo = 1'b0,
    SqeAdmin = 1'b1
  } kh_sqe_kind_e;

  localparam int unsigned NumSqeKinds = 2;

  // Fetch admission, from kh_sqarb: entries counted against their SQ and CQ
  typedef struct packed {
    logic [QidW-1:0] sqid;
    logic [QidW-1:0] cqid;
    logic [3:0] count;
  } kh_fetch_cnt_t;

  // Per-chunk header. It travels with the first segment of a chunk and as
  // the header beat in front of the chunk's data on every stream.
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [WalkerW-1:0] walker;
    logic [ChunkW-1:0] chunk;
    logic last_chunk;
    logic [SlotW-1:0] slot;
    logic fw_slot;
    logic to_host;
    logic [ChunkBytesW-1:0] data_bytes;
    logic [ChunkBytesW-1:0] host_bytes;
    kh_fmt_t fmt;
    logic pract;
    logic [2:0] prchk;
    logic [31:0] ref_tag;
    logic [15:0] app_tag;
    logic [15:0] app_mask;
    logic drop;
  } kh_chunk_hdr_t;

  // Walk job, from kh_cmdctx to kh_ptrwalk
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic to_host;
    logic sgl;
    logic [HaddrW-1:0] dptr1;
    logic [HaddrW-1:0] dptr2;
    logic [LenW-1:0] host_len;
    kh_fmt_t fmt;
    logic pract;
    logic [2:0] prchk;
    logic [31:0] ref_tag;
    logic [15:0] app_tag;
    logic [15:0] app_mask;
    logic fw_slot;
    logic [SlotW-1:0] slot;
    logic [ChunkW-1:0] num_chunks;
  } kh_walk_job_t;

  // Walker bound to a read command, from kh_ptrwalk to kh_media
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [WalkerW-1:0] walker;
  } kh_walker_bind_t;

  // Read chunk ready for a walker, from kh_media to kh_ptrwalk, in chunk order
  typedef struct packed {
    logic [WalkerW-1:0] walker;
    logic [TagW-1:0] tag;
    logic [ChunkW-1:0] chunk;
    logic [SlotW-1:0] slot;
    logic last_chunk;
  } kh_rd_chunk_t;

  // Host segment, from kh_ptrwalk to kh_dmard or kh_dmawr. A segment never
  // crosses a 4 KiB host page or a chunk end. An end mark carries no data.
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [WalkerW-1:0] walker;
    logic [PfnW-1:0] pfn;
    logic [PageOffW-1:0] offset;
    logic [ChunkBytesW-1:0] len;
    logic bit_bucket;
    logic chunk_start;
    logic chunk_end;
    logic last;
    logic end_mark;
    kh_chunk_hdr_t hdr;
  } kh_seg_t;

  // Stream beat between kh_dmard, kh_pi, kh_buf and kh_dmawr. A header beat
  // carries a kh_chunk_hdr_t in data[$bits(kh_chunk_hdr_t)-1:0].
  typedef enum logic [1:0] {
    BeatHdr = 2'd0,
    BeatData = 2'd1,
    BeatMeta = 2'd2
  } kh_beat_kind_e;

  typedef struct packed {
    kh_beat_kind_e kind;
    logic [BeatW-1:0] data;
    logic [BeatBytesW-1:0] bytes;
    logic last;
    logic err;
  } kh_beat_t;

  // Walker release, from kh_dmard or kh_dmawr once the end mark has passed
  typedef struct packed {
    logic [WalkerW-1:0] walker;
    logic [TagW-1:0] tag;
  } kh_walker_rel_t;

  // Chunk read request, from kh_dmawr to kh_buf port 1
  typedef struct packed {
    kh_chunk_hdr_t hdr;
  } kh_chunk_rd_t;

  // Filled write slot, from kh_buf port 0 to kh_media
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [ChunkW-1:0] chunk;
    logic [SlotW-1:0] slot;
    logic last_chunk;
  } kh_slot_fill_t;

  // Slot operations, from kh_media to kh_buf
  typedef enum logic [1:0] {
    SlotAllocRead = 2'd0,
    SlotSetReady = 2'd1,
    SlotFree = 2'd2
  } kh_slot_op_e;

  typedef struct packed {
    kh_slot_op_e op;
    logic [SlotW-1:0] slot;
    logic [TagW-1:0] tag;
    logic has_walker;
  } kh_slot_req_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
  } kh_slot_rsp_t;

  // Media job, from kh_cmdctx to kh_media
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [7:0] opcode;
    logic [NsW-1:0] ns;
    logic [LbaW-1:0] slba;
    logic [NlbW-1:0] nlb;
    kh_fmt_t fmt;
    logic fua;
    logic dealloc;
    logic pract;
    logic [31:0] ref_tag;
    logic [15:0] app_tag;
    logic [15:0] app_mask;
    logic [SlotW-1:0] slot;
    logic [ChunkW-1:0] num_chunks;
  } kh_media_job_t;

  // Events into kh_cmdctx
  typedef enum logic [2:0] {
    EvHostDone = 3'd0,
    EvMediaDone = 3'd1,
    EvError = 3'd2,
    EvChunk0Ready = 3'd3,
    EvFwXferDone = 3'd4
  } kh_evt_kind_e;

  typedef struct packed {
    kh_evt_kind_e kind;
    logic [TagW-1:0] tag;
    kh_status_t status;
  } kh_evt_t;

  typedef enum logic [2:0] {
    EvSrcPtrwalk = 3'd0,
    EvSrcDmard = 3'd1,
    EvSrcDmawr = 3'd2,
    EvSrcPi = 3'd3,
    EvSrcMedia = 3'd4,
    EvSrcBuf = 3'd5
  } kh_evt_src_e;

  localparam int unsigned NumEvtSrc = 6;

  // Completion request, from kh_cmdctx to kh_cpl
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [QidW-1:0] sqid;
    logic [QidW-1:0] cqid;
    logic [CidW-1:0] cid;
    kh_status_t status;
    logic [31:0] dw0;
  } kh_cpl_req_t;

  // Tag return, from kh_cpl on the B response of the entry's burst
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [QidW-1:0] sqid;
  } kh_tag_ret_t;

  // Entries posted to a CQ at grant, from kh_cpl to kh_sqarb
  typedef struct packed {
    logic [QidW-1:0] cqid;
    logic [3:0] count;
  } kh_cq_post_t;

  // Interrupt event, from kh_cpl after the burst's B response
  typedef struct packed {
    logic [VecW-1:0] vector;
    logic [3:0] count;
    logic [StampW-1:0] stamp;
  } kh_irq_evt_t;

  // Drain and power state, from kh_pm
  typedef struct packed {
    logic stop_fetch;
    logic drain;
    logic flr;
    logic quiesced;
  } kh_pm_ctl_t;

endpackage

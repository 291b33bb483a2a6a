// kh_regs unit testbench

module tb_kh_regs;
  import kh_pkg::*;

  localparam kh_cfg_t Cfg = kh_pkg::KhCfg;
  localparam int NumQ = Cfg.num_queues;
  localparam int Vectors = Cfg.vectors;
  localparam int PbaWords = (Vectors + 63) / 64;
  localparam int Watchdog = 2000000;
  localparam int EvtDepth = 8;

  // Window 0 offsets
  localparam logic [15:0] FwId = 16'h0000;
  localparam logic [15:0] FwIrqStatus = 16'h0004;
  localparam logic [15:0] FwIrqEnable = 16'h0008;
  localparam logic [15:0] FwCtrlAck = 16'h000c;
  localparam logic [15:0] FwCtrlStatus = 16'h0010;
  localparam logic [15:0] FwCc = 16'h0014;
  localparam logic [15:0] FwQopQid = 16'h0020;
  localparam logic [15:0] FwQopBaseLo = 16'h0024;
  localparam logic [15:0] FwQopBaseHi = 16'h0028;
  localparam logic [15:0] FwQopSize = 16'h002c;
  localparam logic [15:0] FwQopAttr = 16'h0030;
  localparam logic [15:0] FwQopCmd = 16'h0034;
  localparam logic [15:0] FwQopStatus = 16'h0038;
  localparam logic [15:0] FwDbEvt = 16'h0040;
  localparam logic [15:0] FwDbEvtValue = 16'h0044;
  localparam logic [15:0] FwDbEvtPop = 16'h0048;
  localparam logic [15:0] FwDbEvtCount = 16'h004c;
  localparam logic [15:0] FwPtrQid = 16'h0050;
  localparam logic [15:0] FwPtrSq = 16'h0054;
  localparam logic [15:0] FwPtrCq = 16'h0058;
  localparam logic [15:0] FwPtrSize = 16'h005c;
  localparam logic [15:0] FwPtrEn = 16'h0060;

  // Controller states as firmware reads them
  localparam int StOff = 0;
  localparam int StWaitAck = 1;
  localparam int StAdmin = 2;
  localparam int StReady = 3;
  localparam int StFailed = 4;
  localparam int StDrain = 5;

  logic clk = 1'b0;
  logic rst_n;
  kh_pm_ctl_t pm_ctl;
  logic clr;
  bar_req_t bar_req;
  bar_rsp_t bar_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic fw_irq;
  kh_rb_req_t [7:1] win_req;
  kh_rb_rsp_t [7:1] win_rsp;
  logic [7:1] win_irq;
  kh_msix_req_t msix_req;
  kh_msix_rsp_t msix_rsp;
  logic [NumQ-1:0] sq_nonempty;
  logic [NumQ-1:0] cq_room;
  logic [QidW-1:0] sq_rd_qid;
  logic [QptrW-1:0] sq_rd_tail;
  logic [QptrW-1:0] sq_rd_head;
  kh_ptr_wr_t sq_head_wr;
  logic [QidW-1:0] cq_free_qid;
  logic [QptrW-1:0] cq_free;
  logic [QidW-1:0] cq_rd_qid;
  logic [QptrW-1:0] cq_rd_head;
  logic [QptrW-1:0] cq_rd_tail;
  kh_ptr_wr_t cq_tail_wr;
  logic [QidW-1:0] sqhd_qid;
  logic [QptrW-1:0] sqhd;
  logic sq_db;
  logic cq_db;
  logic fetch_en;
  kh_qcfg_t sq_cfg;
  logic sq_cfg_valid;
  logic sq_cfg_ready;
  kh_qcfg_t cq_cfg;
  logic cq_cfg_valid;
  logic cq_cfg_ready;
  logic drain_req;
  logic drain_done;

  kh_regs dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .pm_ctl_i      (pm_ctl),
      .clr_i         (clr),
      .bar_req_i     (bar_req),
      .bar_rsp_o     (bar_rsp),
      .apb_req_i     (apb_req),
      .apb_rsp_o     (apb_rsp),
      .fw_irq_o      (fw_irq),
      .win_req_o     (win_req),
      .win_rsp_i     (win_rsp),
      .win_irq_i     (win_irq),
      .msix_req_o    (msix_req),
      .msix_rsp_i    (msix_rsp),
      .sq_nonempty_o (sq_nonempty),
      .sq_rd_qid_i   (sq_rd_qid),
      .sq_rd_tail_o  (sq_rd_tail),
      .sq_rd_head_o  (sq_rd_head),
      .sq_head_wr_i  (sq_head_wr),
      .cq_room_o     (cq_room),
      .cq_free_qid_i (cq_free_qid),
      .cq_free_o     (cq_free),
      .cq_rd_qid_i   (cq_rd_qid),
      .cq_rd_head_o  (cq_rd_head),
      .cq_rd_tail_o  (cq_rd_tail),
      .cq_tail_wr_i  (cq_tail_wr),
      .sqhd_qid_i    (sqhd_qid),
      .sqhd_o        (sqhd),
      .sq_db_o       (sq_db),
      .cq_db_o       (cq_db),
      .fetch_en_o    (fetch_en),
      .sq_cfg_o      (sq_cfg),
      .sq_cfg_valid_o(sq_cfg_valid),
      .sq_cfg_ready_i(sq_cfg_ready),
      .cq_cfg_o      (cq_cfg),
      .cq_cfg_valid_o(cq_cfg_valid),
      .cq_cfg_ready_i(cq_cfg_ready),
      .drain_req_o   (drain_req),
      .drain_done_i  (drain_done)
  );

  always #5 clk = ~clk;

  int unsigned cycle;
  int unsigned errors;

  task automatic fail(input string what);
    $display("[%0d] MISMATCH %s", cycle, what);
    errors++;
    $fatal(1, "tb_kh_regs: %s", what);
  endtask

  // Inputs change just after the falling edge
  task automatic tick(input int n = 1);
    repeat (n) @(negedge clk);
    #1;
  endtask

  // Random knobs, set per phase
  int bp_pct;  // backpressure on every output channel, in percent
  bit slow_units;  // kh_irq and window units answer late
  int gap_pct;  // idle cycles between host beats
  bit unit_traffic;  // kh_sqarb and kh_cpl pointer writes
  kh_ptr_wr_t force_hw;  // one head write in the next driven cycle
  kh_ptr_wr_t force_tw;  // one tail write in the next driven cycle

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Pointer file
  int m_sq_tail[NumQ];
  int m_sq_head[NumQ];
  int m_sq_size[NumQ];
  int m_cq_head[NumQ];
  int m_cq_tail[NumQ];
  int m_cq_size[NumQ];
  bit m_sq_en[NumQ];
  bit m_cq_en[NumQ];
  bit m_nonempty[NumQ];
  bit m_room[NumQ];

  // BAR registers and controller
  logic [31:0] m_cc;
  logic [31:0] m_aqa;
  logic [63:0] m_asq;
  logic [63:0] m_acq;
  bit m_rdy;
  bit m_cfs;
  logic [1:0] m_shst;
  int m_state;
  logic [3:0] m_check;
  bit m_admin_sent;

  // Queue configuration channels
  bit m_sq_valid;
  bit m_cq_valid;
  kh_qcfg_t m_sq_exp;
  kh_qcfg_t m_cq_exp;
  bit m_qop_err;
  int m_qop_reason;
  bit m_sq_live[NumQ];
  bit m_cq_live[NumQ];
  int m_sq_cq[NumQ];

  // Firmware window 0
  logic [15:0] m_irq_enable;
  bit m_en_evt;
  bit m_shn_evt;
  bit m_ovf;
  logic [7:0] m_qop_qid;
  logic [31:0] m_qop_base_lo;
  logic [31:0] m_qop_base_hi;
  logic [15:0] m_qop_size;
  logic [18:0] m_qop_attr;
  logic [7:0] m_ptr_qid;
  bit m_irq;

  // Doorbell events
  typedef struct {
    int qid;
    int sq_kind;
    int cq_kind;
    int sq_value;
    int cq_value;
  } evt_t;
  evt_t m_evt_fifo[$];
  bit m_evt_pending;
  evt_t m_evt_next;

  // Host write bursts taken by the engine whose beats the port has not all accepted
  typedef struct {
    logic [7:0] id;
    logic [15:0] addr;
    int len;
    int size;
    int burst;
    int beat;
  } burst_t;
  burst_t m_wr_burst[$];

  // W beats accepted at the port and not yet applied
  typedef struct {
    logic [7:0] id;
    logic [15:0] base;
    bit last;
    logic [63:0] data;
    logic [7:0] strb;
    int cycle;
  } wbeat_t;
  wbeat_t m_w_held[$];

  // Expected host responses
  typedef struct {
    logic [7:0] id;
    logic [63:0] data;
    bit from_msix;
    bit last;
    bit settled;
    logic [15:0] base;
  } rbeat_t;
  rbeat_t exp_r[$];
  logic [7:0] exp_b[$];

  // Expected requests into kh_irq
  typedef struct {
    bit write;
    logic [11:0] addr;
    bit pba;
    logic [63:0] wdata;
    logic [7:0] wstrb;
  } msix_exp_t;
  msix_exp_t exp_msix[$];

  logic [63:0] last_r_data;

  // APB transfer in progress
  bit m_apb_started;
  logic [31:0] m_apb_rdata;
  bit m_apb_err;
  bit m_apb_forward;

  // Counters for the end report
  int unsigned n_db_ok, n_db_bad_reg, n_db_bad_val, n_evt_drop, n_rbeats, n_wbeats, n_msix;
  int unsigned
      n_cfg, n_clr, n_flr, n_win, n_win_abort, n_head_wr, n_tail_wr, n_msix_abort, n_msix_kept;
  int unsigned n_w_after_clr, n_w_dropped;

  function automatic bit cq_full(input int head, input int tail, input int size);
    int next;
    next = (tail == size) ? 0 : tail + 1;
    return next == head;
  endfunction

  function automatic int cq_free_count(input int q);
    int entries;
    entries = m_cq_size[q] + 1;
    return (m_cq_head[q] - m_cq_tail[q] - 1 + 2 * entries) % entries;
  endfunction

  function automatic void refresh_flags();
    for (int q = 0; q < NumQ; q++) begin
      m_nonempty[q] = m_sq_en[q] && (m_sq_tail[q] != m_sq_head[q]);
      m_room[q] = m_cq_en[q] && !cq_full(m_cq_head[q], m_cq_tail[q], m_cq_size[q]);
    end
  endfunction

  function automatic void clear_queues();
    for (int q = 0; q < NumQ; q++) begin
      m_sq_tail[q] = 0;
      m_sq_head[q] = 0;
      m_sq_size[q] = 0;
      m_cq_head[q] = 0;
      m_cq_tail[q] = 0;
      m_cq_size[q] = 0;
      m_sq_en[q]   = 0;
      m_cq_en[q]   = 0;
    end
  endfunction

  function automatic void model_reset();
    clear_queues();
    refresh_flags();
    m_cc = 0;
    m_aqa = 0;
    m_asq = 0;
    m_acq = 0;
    m_rdy = 0;
    m_cfs = 0;
    m_shst = 0;
    m_state = StOff;
    m_check = 0;
    m_admin_sent = 0;
    m_sq_valid = 0;
    m_cq_valid = 0;
    m_qop_err = 0;
    m_qop_reason = 0;
    foreach (m_sq_live[q]) begin
      m_sq_live[q] = 0;
      m_cq_live[q] = 0;
    end
    m_irq_enable = 0;
    m_en_evt = 0;
    m_shn_evt = 0;
    m_ovf = 0;
    m_qop_qid = 0;
    m_qop_base_lo = 0;
    m_qop_base_hi = 0;
    m_qop_size = 0;
    m_qop_attr = 0;
    m_ptr_qid = 0;
    m_irq = 0;
    m_evt_fifo.delete();
    m_evt_pending = 0;
    m_wr_burst.delete();
    m_w_held.delete();
    exp_r.delete();
    exp_b.delete();
    exp_msix.delete();
    m_apb_started = 0;
  endfunction

  // Byte merge
  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] r;
    for (int b = 0; b < 4; b++) r[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
    return r;
  endfunction

  // BAR read value of an 8-byte aligned beat
  function automatic logic [63:0] bar_local(input logic [15:0] base, input logic [31:0] cc);
    case (base)
      16'h0000: return {32'h0000_0020, 8'd20, 5'd0, 2'b01, 1'b1, 16'hffff};
      16'h0008: return {32'h0, 32'h0001_0400};
      16'h0010: return {cc, 32'h0};
      16'h0018: return {28'h0, m_shst, m_cfs, m_rdy, 32'h0};
      16'h0020: return {m_aqa, 32'h0};
      16'h0028: return {m_asq[63:12], 12'h0};
      16'h0030: return {m_acq[63:12], 12'h0};
      default:  return '0;
    endcase
  endfunction

  typedef enum int {
    RegionLocal,
    RegionDoorbell,
    RegionTable,
    RegionPba,
    RegionNone
  } region_e;

  function automatic region_e region_of(input logic [15:0] base);
    if (base < 16'h1000) return RegionLocal;
    if (base < 16'h1000 + 8 * NumQ) return RegionDoorbell;
    if (base >= 16'h2000 && base < 16'h2000 + 16 * Vectors) return RegionTable;
    if (base >= 16'h3000 && base < 16'h3000 + 8 * PbaWords) return RegionPba;
    return RegionNone;
  endfunction

  // Address of beat n of a burst, from the AXI rules
  function automatic logic [15:0] beat_addr(input logic [15:0] start, input int size,
                                            input int burst, input int len, input int n);
    int bytes;
    int aligned;
    int addr;
    int total;
    int lower;
    bytes   = 1 << size;
    aligned = (int'(start) / bytes) * bytes;
    if (burst == 0) return start;
    if (n == 0) return start;
    if (burst == 1) return 16'(aligned + n * bytes);
    total = bytes * (len + 1);
    lower = (int'(start) / total) * total;
    addr  = aligned + n * bytes;
    while (addr >= lower + total) addr -= total;
    return 16'(addr);
  endfunction

  // Doorbell decision in stage 1, from the state before the edge and the
  // enables of stage 0
  typedef struct {
    bit sq_touch;
    bit cq_touch;
    bit sq_ok;
    bit cq_ok;
    int sq_new;
    int cq_new;
    int sq_kind;
    int cq_kind;
  } db_t;

  function automatic db_t doorbell(input int q, input logic [63:0] data, input logic [7:0] strb,
                                   input bit sq_en, input bit cq_en);
    db_t d;
    int  head;
    int  tail;
    bit  window_ok;
    d.sq_touch = (strb[3:0] != 0);
    d.cq_touch = (strb[7:4] != 0);
    d.sq_new = data[15:0];
    d.cq_new = data[47:32];
    d.sq_ok = sq_en && d.sq_new <= m_sq_size[q];
    head = m_cq_head[q];
    tail = m_cq_tail[q];
    if (head <= tail) window_ok = d.cq_new >= head && d.cq_new <= tail;
    else window_ok = d.cq_new >= head || d.cq_new <= tail;
    d.cq_ok   = cq_en && d.cq_new <= m_cq_size[q] && window_ok;
    d.sq_kind = !d.sq_touch ? 0 : !sq_en ? 1 : !d.sq_ok ? 2 : 0;
    d.cq_kind = !d.cq_touch ? 0 : !cq_en ? 1 : !d.cq_ok ? 2 : 0;
    return d;
  endfunction

  // Firmware window 0 read value before the edge
  function automatic logic [31:0] fw_read(input logic [11:0] off, output bit hit);
    logic [31:0] v;
    int pq;
    evt_t h;
    hit = 1;
    v   = 0;
    pq  = m_ptr_qid;
    if (m_evt_fifo.size() > 0) h = m_evt_fifo[0];
    else h = '{0, 0, 0, 0, 0};
    case (16'(off))
      FwId: v = 32'h4b48_0100;
      FwIrqStatus: v = irq_status();
      FwIrqEnable: v = 32'(m_irq_enable);
      FwCtrlAck: v = 0;
      FwCtrlStatus: begin
        v[2:0] = 3'(m_state);
        v[7:4] = m_check;
        v[8] = m_cc[0];
        v[9] = m_rdy;
        v[10] = m_cfs;
        v[12:11] = m_shst;
      end
      FwCc: v = m_cc;
      FwQopQid: v = 32'(m_qop_qid);
      FwQopBaseLo: v = {m_qop_base_lo[31:12], 12'h0};
      FwQopBaseHi: v = m_qop_base_hi;
      FwQopSize: v = 32'(m_qop_size);
      FwQopAttr: v = 32'(m_qop_attr);
      FwQopCmd: v = 0;
      FwQopStatus: v = {25'h0, 3'(m_qop_reason), 2'b00, m_qop_err, m_sq_valid | m_cq_valid};
      FwDbEvt: begin
        if (m_evt_fifo.size() > 0) begin
          v = {1'b1, 19'h0, 2'(h.cq_kind), 2'(h.sq_kind), 8'(h.qid)};
        end
      end
      FwDbEvtValue: if (m_evt_fifo.size() > 0) v = {16'(h.cq_value), 16'(h.sq_value)};
      FwDbEvtPop: v = 0;
      FwDbEvtCount: v = m_evt_fifo.size();
      FwPtrQid: v = 32'(m_ptr_qid);
      FwPtrSq: v = fw_ptr_prev[0];
      FwPtrCq: v = fw_ptr_prev[1];
      FwPtrSize: v = fw_ptr_prev[2];
      FwPtrEn: v = fw_ptr_prev[3];
      default: hit = 0;
    endcase
    return v;
  endfunction

  function automatic logic [15:0] irq_status();
    logic [15:0] s;
    s = 0;
    s[0] = m_en_evt;
    s[1] = m_shn_evt;
    s[2] = (m_evt_fifo.size() > 0);
    s[3] = m_ovf;
    s[15:9] = win_irq;
    return s;
  endfunction

  // ==========================================================================
  // Stimulus state, driven after each falling edge
  // ==========================================================================

  // Host transactions
  typedef struct {
    bit write;
    logic [7:0] id;
    logic [15:0] addr;
    int len;
    int size;
    int burst;
    logic [63:0] data[$];
    logic [7:0] strb[$];
  } txn_t;
  txn_t aw_pend[$];
  txn_t w_pend[$];
  txn_t ar_pend[$];
  int w_beat;
  int outstanding;
  logic [7:0] next_id;

  // Handshakes seen at the last rising edge
  bit aw_fire, w_fire, ar_fire, r_fire, b_fire;

  // Beats taken from the intake skid buffers by the BAR engine
  // The register model follows these, and the intake check below compares
  // them with the beats handshaked at the port.
  bit aw_take, w_take, ar_take;
  bar_ax_t take_aw;
  bar_ax_t take_ar;
  bar_w_t take_w;
  bar_ax_t port_aw[$];
  bar_ax_t port_ar[$];
  bar_w_t port_w[$];
  int port_w_cycle[$];
  logic [15:0] port_w_base[$];
  int last_clr_cycle = -1;
  int w_wait;
  bit w_clr_between;
  int n_late_beats;
  int last_w_take_cycle = -2;
  int port_aw_open;
  int n_wait_beats;

  // kh_irq model
  typedef struct {
    bit read;
    logic [63:0] data;
    int due;
  } msix_ans_t;
  msix_ans_t msix_ans[$];
  logic [63:0] msix_table[2*Vectors];
  logic [63:0] msix_pba[PbaWords];
  logic [63:0] msix_rd_log[$];

  // Firmware window units
  typedef struct {
    logic [31:0] rdata;
    bit err;
    int due;
  } win_ans_t;
  win_ans_t win_ans[8][$];
  logic [31:0] win_mem[8][1024];
  logic [31:0] win_last_rdata;
  bit win_last_err;

  // APB transfer being driven
  logic [15:0] apb_addr;
  bit apb_write;
  logic [31:0] apb_wdata;
  logic [3:0] apb_strb;

  // Pointer writers, and their writes of the last two cycles
  bit head_wr_last[NumQ];
  bit tail_wr_last[NumQ];
  bit head_wr_prev[NumQ];
  bit tail_wr_prev[NumQ];

  // Pointer pipeline, operations taken in the previous cycle
  typedef struct {
    bit valid;
    int q;
    logic [63:0] data;
    logic [7:0] strb;
    bit sq_en;
    bit cq_en;
    bit sq_kill;
    bit cq_kill;
  } db_stage_t;

  typedef struct {
    bit valid;
    int q;
    int ptr;
    bit kill;
  } wr_stage_t;

  db_stage_t p_db;
  wr_stage_t p_hw;
  wr_stage_t p_tw;

  // Expected registered reads
  bit sq_exp_valid;
  int sq_exp_qid;
  logic [15:0] sq_exp_tail;
  logic [15:0] sq_exp_head;
  bit cq_exp_valid;
  int cq_exp_qid;
  logic [15:0] cq_exp_head;
  logic [15:0] cq_exp_tail;
  bit sqhd_exp_valid;
  logic [15:0] sqhd_exp;
  bit free_exp_valid;
  int free_exp_qid;
  logic [15:0] free_exp;
  bit free_pipe_valid;
  int free_pipe_qid;
  logic [15:0] free_pipe;

  // Firmware view of the previous cycle and of this one
  logic [31:0] fw_ptr_prev[4];
  logic [31:0] fw_ptr_now[4];

  // kh_pm model
  int drain_wait;
  bit drain_auto;

  // ==========================================================================
  // Model update at each rising edge
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      free_exp_valid = 0;
      free_pipe_valid = 0;
      sq_exp_valid = 0;
      cq_exp_valid = 0;
      sqhd_exp_valid = 0;
      p_db.valid = 0;
      p_hw.valid = 0;
      p_tw.valid = 0;
      for (int i = 0; i < 4; i++) begin
        fw_ptr_prev[i] = '0;
        fw_ptr_now[i]  = '0;
      end
      aw_fire = 0;
      w_fire  = 0;
      ar_fire = 0;
      r_fire  = 0;
      b_fire  = 0;
      aw_take = 0;
      w_take  = 0;
      ar_take = 0;
      port_aw.delete();
      port_ar.delete();
      port_w.delete();
      port_w_cycle.delete();
      port_w_base.delete();
      port_aw_open = 0;
    end else begin
      model_edge();
    end
  end

  task automatic model_edge();
    bit en_fall;
    bit en_rise;
    bit shn_start;
    bit admin_load;
    bit accept;
    bit refuse;
    bit shn_done;
    bit qop;
    logic [2:0] qop_cmd;
    bit qop_ok;
    int qop_reason;
    bit pop;
    bit w1c_en;
    bit w1c_shn;
    bit w1c_ovf;
    bit evt_push_ok;
    bit db_valid;
    int db_q;
    db_t d;
    logic [31:0] cc_new;
    bit flr;
    bit msix_wr_take;
    bit w_apply;
    wbeat_t held;
    bit sq_apply;
    bit cq_apply;
    bit next_irq;
    int next_state;
    bit pre_sq_en;
    bit pre_cq_en;

    flr = clr & pm_ctl.flr;
    next_irq = |(irq_status() & m_irq_enable);
    aw_fire = bar_req.aw_valid & bar_rsp.aw_ready;
    w_fire = bar_req.w_valid & bar_rsp.w_ready;
    ar_fire = bar_req.ar_valid & bar_rsp.ar_ready;
    r_fire = bar_rsp.r_valid & bar_req.r_ready;
    b_fire = bar_rsp.b_valid & bar_req.b_ready;
    aw_take = dut.u_bar.aw_hs;
    w_take = dut.u_bar.w_hs;
    ar_take = dut.u_bar.ar_hs;
    take_aw = dut.u_bar.aw_in;
    take_ar = dut.u_bar.ar_in;
    take_w = dut.u_bar.w_in;

    // ---- Intake: every port beat reaches the engine once, in order and unchanged
    if (aw_take) begin
      if (port_aw.size() == 0 || take_aw !== port_aw[0])
        fail("AW taken that the port did not give");
      else void'(port_aw.pop_front());
    end
    if (ar_take) begin
      if (port_ar.size() == 0 || take_ar !== port_ar[0])
        fail("AR taken that the port did not give");
      else void'(port_ar.pop_front());
    end
    if (w_take) begin
      if (port_w.size() == 0 || take_w !== port_w[0]) fail("W taken that the port did not give");
      else begin
        logic [15:0] base;
        region_e r;
        void'(port_w.pop_front());
        w_wait = int'(cycle) - port_w_cycle.pop_front();
        w_clr_between = last_clr_cycle >= int'(cycle) - w_wait;
        base = port_w_base.pop_front();
        r = region_of(base);

        // Check that a doorbell beat is taken in the cycle after its W handshake
        // unless a clear came between. Other beats outside the MSI-X window may
        // also wait behind an earlier beat of their burst.
        if (r == RegionDoorbell && !w_clr_between) begin
          if (w_wait != 1)
            fail($sformatf(
                 "doorbell beat at %h taken %0d cycles after its W handshake", base, w_wait));
        end else if (r != RegionTable && r != RegionPba && !w_clr_between && w_wait != 1 &&
                     last_w_take_cycle != int'(cycle) - 1) begin
          fail($sformatf("W beat at %h taken %0d cycles after its handshake", base, w_wait));
        end else if (w_wait > 1) begin
          n_late_beats++;
        end
        last_w_take_cycle = int'(cycle);
      end
    end
    if (w_fire && port_aw_open == 0) fail("W beat accepted at the port before its AW");
    if (aw_fire) begin
      port_aw.push_back(bar_req.aw);
      port_aw_open++;
    end
    if (ar_fire) port_ar.push_back(bar_req.ar);
    if (clr) last_clr_cycle = int'(cycle);
    if (w_fire) begin
      port_w.push_back(bar_req.w);
      port_w_cycle.push_back(int'(cycle));
      if (bar_req.w.last) port_aw_open--;
    end

    // ---- Host write beats, held from the port handshake
    if (w_fire) begin
      burst_t b;
      wbeat_t hb;
      logic [15:0] a;
      if (m_wr_burst.size() == 0) fail("W beat accepted before its AW was taken");
      else begin
        b = m_wr_burst[0];
        a = beat_addr(b.addr, b.size, b.burst, b.len, b.beat);
        hb.id = b.id;
        hb.base = {a[15:3], 3'b000};
        hb.last = (b.beat == b.len);
        hb.data = bar_req.w.data;
        hb.strb = bar_req.w.strb;
        hb.cycle = int'(cycle);
        if (bar_req.w.last !== hb.last) fail("wlast driven wrong by the testbench");
        m_w_held.push_back(hb);
        port_w_base.push_back(hb.base);
        b.beat++;
        if (b.beat > b.len) void'(m_wr_burst.pop_front());
        else m_wr_burst[0] = b;
      end
    end
    if (port_aw.size() > 2 || port_ar.size() > 2 || port_w.size() > 2)
      fail("intake holds more than two beats");
    if (clr && w_fire) n_wait_beats++;

    // ---- Registered outputs against the model
    for (int q = 0; q < NumQ; q++) begin
      if (sq_nonempty[q] !== m_nonempty[q])
        fail($sformatf("sq_nonempty[%0d]=%b model %b", q, sq_nonempty[q], m_nonempty[q]));
      if (cq_room[q] !== m_room[q])
        fail($sformatf("cq_room[%0d]=%b model %b", q, cq_room[q], m_room[q]));
    end
    if (fetch_en !== (m_rdy && m_shst == 0)) fail("fetch_en");
    if (drain_req !== (m_state == StDrain))
      fail($sformatf("drain_req %b state %0d", drain_req, m_state));
    if (sq_cfg_valid !== m_sq_valid) fail("sq_cfg_valid");
    if (cq_cfg_valid !== m_cq_valid) fail("cq_cfg_valid");
    if (fw_irq !== m_irq) fail($sformatf("fw_irq %b model %b", fw_irq, m_irq));

    // ---- Same-cycle read ports
    check_read_ports();

    // ---- The registers take nothing during a clear
    // The intake may take a beat at the port, and holds it until the clear ends.
    if (clr && (aw_take || w_take || ar_take)) fail("BAR transfer taken during a clear");

    // ---- Host writes
    if (aw_take) begin
      burst_t b;
      b.id = take_aw.id;
      b.addr = take_aw.addr;
      b.len = take_aw.len;
      b.size = (take_aw.size > 3) ? 3 : take_aw.size;
      b.burst = take_aw.burst;
      b.beat = 0;
      m_wr_burst.push_back(b);
    end

    db_valid = 0;
    en_fall = 0;
    en_rise = 0;
    shn_start = 0;
    cc_new = m_cc;

    // Apply the oldest held beat
    // A beat acts in the cycle after its W handshake, one beat per cycle in
    // port order. A beat of the MSI-X window acts when kh_irq takes it, and
    // the beats behind it wait. Nothing acts in a clear.
    msix_wr_take = msix_req.valid && msix_rsp.ready && msix_req.write;
    w_apply = 0;
    if (!clr && m_w_held.size() != 0 && m_w_held[0].cycle < int'(cycle)) begin
      region_e r;
      r = region_of(m_w_held[0].base);
      w_apply = (r == RegionTable || r == RegionPba) ? msix_wr_take : 1'b1;
    end
    if (w_apply) begin
      logic [15:0] base;
      region_e r;
      held = m_w_held.pop_front();
      base = held.base;
      r = region_of(base);
      n_wbeats++;
      if (last_clr_cycle > held.cycle) n_w_after_clr++;
      case (r)
        RegionLocal: begin
          logic [63:0] data;
          logic [ 7:0] strb;
          data = held.data;
          strb = held.strb;
          if (base == 16'h0010 && strb[7:4] != 0) begin
            cc_new = merge(m_cc, data[63:32], strb[7:4]) & 32'h00ff_fff1;
            en_rise = cc_new[0] & ~m_cc[0];
            en_fall = ~cc_new[0] & m_cc[0];
            shn_start = (cc_new[15:14] != 0) && (m_shst == 0);
          end
          if (base == 16'h0020 && strb[7:4] != 0)
            m_aqa = merge(m_aqa, data[63:32], strb[7:4]) & 32'h0fff_0fff;
          if (base == 16'h0028) begin
            if (strb[3:0] != 0)
              m_asq[31:0] = merge(m_asq[31:0], data[31:0], strb[3:0]) & 32'hffff_f000;
            if (strb[7:4] != 0) m_asq[63:32] = merge(m_asq[63:32], data[63:32], strb[7:4]);
          end
          if (base == 16'h0030) begin
            if (strb[3:0] != 0)
              m_acq[31:0] = merge(m_acq[31:0], data[31:0], strb[3:0]) & 32'hffff_f000;
            if (strb[7:4] != 0) m_acq[63:32] = merge(m_acq[63:32], data[63:32], strb[7:4]);
          end
        end
        RegionDoorbell: begin
          db_valid = 1;
          db_q = (base - 16'h1000) >> 3;
        end
        default: ;
      endcase
      if (held.last) exp_b.push_back(held.id);
    end
    if (msix_wr_take && !w_apply) fail("MSI-X table write taken with no table beat held");

    // ---- Doorbell
    // The wake comes at decode for an enabled queue, and the check one cycle
    // later in stage 1
    if (sq_db !== (db_valid && held.strb[3:0] != 0 && m_sq_en[db_q]))
      fail($sformatf("sq_db %b", sq_db));
    if (cq_db !== (db_valid && held.strb[7:4] != 0 && m_cq_en[db_q]))
      fail($sformatf("cq_db %b", cq_db));
    if (p_db.valid) d = doorbell(p_db.q, p_db.data, p_db.strb, p_db.sq_en, p_db.cq_en);
    if (db_valid) begin
      pre_sq_en = m_sq_en[db_q];
      pre_cq_en = m_cq_en[db_q];
    end

    // ---- Host reads, all earlier writes have taken effect
    if (ar_take) begin
      int size;
      size = (take_ar.size > 3) ? 3 : take_ar.size;
      if (m_wr_burst.size() != 0 || m_w_held.size() != 0)
        fail("read accepted while a write burst is unfinished");
      for (int n = 0; n <= take_ar.len; n++) begin
        logic [15:0] a;
        logic [15:0] base;
        region_e r;
        rbeat_t rb;
        a = beat_addr(take_ar.addr, size, take_ar.burst, take_ar.len, n);
        base = {a[15:3], 3'b000};
        r = region_of(base);
        rb.id = take_ar.id;
        rb.base = base;
        rb.last = (n == take_ar.len);
        rb.from_msix = (r == RegionTable || r == RegionPba);
        rb.data = (r == RegionLocal) ? bar_local(base, cc_new) : '0;
        rb.settled = 1;

        // CSTS may move between the AR and the read of its beat while
        // firmware or kh_pm can still act, so it is checked only when settled
        if (r == RegionLocal && base == 16'h0018 &&
            (m_state == StWaitAck || m_state == StAdmin || m_state == StDrain || m_shst == 1 ||
             en_rise || en_fall || shn_start)) begin
          rb.settled = 0;
        end
        if (rb.from_msix) begin
          msix_exp_t e;
          e.write = 0;
          e.pba   = (r == RegionPba);
          e.addr  = 12'(base - (e.pba ? 16'h3000 : 16'h2000));
          e.wdata = 'x;
          e.wstrb = 0;
          exp_msix.push_back(e);
        end
        exp_r.push_back(rb);
      end
    end

    if (b_fire) begin
      if (exp_b.size() == 0) fail("unexpected B");
      else if (bar_rsp.b.id !== exp_b[0] || bar_rsp.b.resp !== 2'b00) fail("B id or resp");
      void'(exp_b.pop_front());
      outstanding--;
    end

    if (r_fire) begin
      rbeat_t rb;
      logic [63:0] expect_data;
      if (exp_r.size() == 0) fail("unexpected R");
      rb = exp_r.pop_front();
      expect_data = rb.data;
      if (rb.from_msix) begin
        if (msix_rd_log.size() == 0) fail("R beat from MSI-X without an answer");
        expect_data = msix_rd_log.pop_front();
      end
      if (bar_rsp.r.id !== rb.id || bar_rsp.r.last !== rb.last || bar_rsp.r.resp !== 2'b00) begin
        fail("R id, last or resp");
      end
      if ((rb.settled || rb.from_msix) && bar_rsp.r.data !== expect_data) begin
        fail($sformatf("R data %h expected %h at %h", bar_rsp.r.data, expect_data, rb.base));
      end
      n_rbeats++;
      last_r_data = bar_rsp.r.data;
      if (rb.last) outstanding--;
    end

    // ---- Requests into kh_irq
    if (msix_req.valid && msix_rsp.ready) begin
      msix_exp_t e;
      msix_ans_t ans;
      int idx;
      if (msix_req.write) begin
        e.write = 1;
        e.pba   = (region_of(held.base) == RegionPba);
        e.addr  = 12'(held.base - (e.pba ? 16'h3000 : 16'h2000));
        e.wdata = held.data;
        e.wstrb = held.strb;
      end else if (exp_msix.size() == 0) begin
        fail("unexpected MSI-X request");
      end else begin
        e = exp_msix.pop_front();
      end
      if (msix_req.write !== e.write || msix_req.addr !== e.addr || msix_req.pba !== e.pba) begin
        fail($sformatf(
             "MSI-X request w%b a%h p%b expected w%b a%h p%b",
             msix_req.write,
             msix_req.addr,
             msix_req.pba,
             e.write,
             e.addr,
             e.pba
             ));
      end
      if (e.write && (msix_req.wdata !== e.wdata || msix_req.wstrb !== e.wstrb))
        fail("MSI-X write data");
      idx = msix_req.addr >> 3;
      ans.read = !e.write;
      ans.due = cycle + 1 + (slow_units ? 80 : $urandom_range(3));
      if (e.write) begin
        for (int b = 0; b < 8; b++) begin
          if (e.wstrb[b]) begin
            if (e.pba) msix_pba[idx][8*b+:8] = e.wdata[8*b+:8];
            else msix_table[idx][8*b+:8] = e.wdata[8*b+:8];
          end
        end
        ans.data = 0;
      end else begin
        ans.data = e.pba ? msix_pba[idx] : msix_table[idx];
      end
      msix_ans.push_back(ans);
      n_msix++;
    end
    if (msix_rsp.rvalid) begin
      msix_ans_t ans;
      ans = msix_ans.pop_front();
      if (ans.read) msix_rd_log.push_back(ans.data);
    end
    if (flr) begin
      // An FLR clear discards every held beat, which the host sent ahead of
      // the FLR, and its burst still ends with a B
      foreach (m_w_held[i]) begin
        if (m_w_held[i].last) exp_b.push_back(m_w_held[i].id);
        n_w_dropped++;
      end
      m_w_held.delete();
    end
    if (flr) begin
      // An FLR clear empties kh_irq's table, so answers not yet given are lost
      // and a waiting read completes with zero data
      foreach (msix_ans[i]) begin
        if (msix_ans[i].read) begin
          msix_rd_log.push_back('0);
          n_msix_abort++;
        end
      end
      msix_ans.delete();
    end else if (clr) begin
      // A controller reset clear keeps the table, so every answer still comes
      foreach (msix_ans[i]) begin
        if (msix_ans[i].read) n_msix_kept++;
      end
    end

    // ---- APB
    accept = 0;
    refuse = 0;
    shn_done = 0;
    qop = 0;
    qop_cmd = 0;
    pop = 0;
    w1c_en = 0;
    w1c_shn = 0;
    w1c_ovf = 0;
    if (apb_req.psel && apb_req.penable && !m_apb_started && !clr) begin
      logic [ 3:0] w;
      logic [11:0] off;
      m_apb_started = 1;
      w = apb_req.paddr[15:12];
      off = apb_req.paddr[11:0];
      m_apb_forward = (w >= 1 && w <= 7);
      if (w == 0) begin
        bit hit;
        logic [31:0] rv;
        logic [31:0] mv;
        logic [31:0] wd;
        logic [3:0] st;
        rv = fw_read(off, hit);
        m_apb_rdata = apb_req.pwrite ? 0 : rv;
        m_apb_err = !hit;
        wd = apb_req.pwdata;
        st = apb_req.pstrb;
        mv = merge(rv, wd, st);
        if (apb_req.pwrite) begin
          case (16'(off))
            FwIrqStatus: begin
              w1c_en  = st[0] & wd[0];
              w1c_shn = st[0] & wd[1];
              w1c_ovf = st[0] & wd[3];
            end
            FwIrqEnable: m_irq_enable = mv[15:0] & 16'hfe0f;
            FwCtrlAck: begin
              accept   = st[0] & wd[0];
              refuse   = st[0] & wd[1];
              shn_done = st[0] & wd[2];
            end
            FwQopQid: m_qop_qid = mv[7:0];
            FwQopBaseLo: m_qop_base_lo = mv & 32'hffff_f000;
            FwQopBaseHi: m_qop_base_hi = mv;
            FwQopSize: m_qop_size = mv[15:0];
            FwQopAttr: m_qop_attr = mv[18:0];
            FwQopCmd: begin
              qop = st[0];
              qop_cmd = wd[2:0];
            end
            FwDbEvtPop: pop = (m_evt_fifo.size() > 0);
            FwPtrQid: m_ptr_qid = mv[7:0];
            default: ;
          endcase
        end
      end else if (w >= 8) begin
        m_apb_rdata = 0;
        m_apb_err   = 1;
      end
    end
    if (apb_req.psel && apb_req.penable && apb_rsp.pready) begin
      if (!m_apb_started) fail("pready before the transfer started");
      m_apb_started = 0;
    end

    // ---- Config handshakes
    sq_apply = m_sq_valid && sq_cfg_ready && !clr;
    cq_apply = m_cq_valid && cq_cfg_ready && !clr;
    if (sq_apply) begin
      if (sq_cfg !== m_sq_exp) fail($sformatf("sq_cfg %p expected %p", sq_cfg, m_sq_exp));
      n_cfg++;
    end
    if (cq_apply) begin
      if (cq_cfg !== m_cq_exp) fail($sformatf("cq_cfg %p expected %p", cq_cfg, m_cq_exp));
      n_cfg++;
    end

    // ---- Controller sequencing
    next_state = m_state;
    case (m_state)
      StOff: if (en_rise) next_state = StWaitAck;
      StWaitAck: begin
        if (en_fall) next_state = StDrain;
        else if (refuse || (accept && m_check != 0)) next_state = StFailed;
        else if (accept) next_state = StAdmin;
      end
      StAdmin: begin
        if (en_fall) next_state = StDrain;
        else if (m_admin_sent && !m_sq_valid && !m_cq_valid) next_state = StReady;
      end
      StReady, StFailed: if (en_fall) next_state = StDrain;
      StDrain: if (drain_done) next_state = cc_new[0] ? StWaitAck : StOff;
      default: ;
    endcase
    admin_load = (m_state == StAdmin) && !m_admin_sent && !m_sq_valid && !m_cq_valid && !clr && !en_fall;

    qop_ok = 0;
    qop_reason = 0;
    if (qop) begin
      bit is_sq;
      bit is_cq;
      bit bound;
      is_sq = (qop_cmd == 1) || (qop_cmd == 2);
      is_cq = (qop_cmd == 3) || (qop_cmd == 4);
      bound = 0;
      foreach (m_sq_live[q]) if (m_sq_live[q] && m_sq_cq[q] == int'(m_qop_qid)) bound = 1;
      // Reasons: 1 busy, 2 queue identifier, 3 CQ missing, 4 vector, 5 SQ still bound
      if (m_sq_valid || m_cq_valid || m_state == StAdmin || clr) qop_reason = 1;
      else if (!(is_sq || is_cq) || m_qop_qid == 0 || m_qop_qid >= NumQ ||
               (qop_cmd == 1 && (m_qop_attr[7:0] == 0 || m_qop_attr[7:0] >= NumQ)))
        qop_reason = 2;
      else if (qop_cmd == 1 && !m_cq_live[m_qop_attr[7:0]]) qop_reason = 3;
      else if (qop_cmd == 3 && m_qop_attr[15:8] >= Cfg.vectors) qop_reason = 4;
      else if (qop_cmd == 4 && bound) qop_reason = 5;
      qop_ok = (qop_reason == 0);
    end

    // ---- Doorbell event from the previous cycle enters the queue
    evt_push_ok = 0;
    if (m_evt_pending && !clr) begin
      if (m_evt_fifo.size() < EvtDepth) evt_push_ok = 1;
      else begin
        m_ovf = 1;
        n_evt_drop++;
      end
    end


    // ==== Apply updates

    // Event queue
    if (pop) void'(m_evt_fifo.pop_front());
    if (evt_push_ok) m_evt_fifo.push_back(m_evt_next);
    m_evt_pending = 0;
    if (p_db.valid && !clr && (d.sq_kind != 0 || d.cq_kind != 0)) begin
      m_evt_pending = 1;
      m_evt_next = '{p_db.q, d.sq_kind, d.cq_kind, d.sq_new, d.cq_new};
    end
    if (p_db.valid) begin
      if (d.sq_kind == 1 || d.cq_kind == 1) n_db_bad_reg++;
      if (d.sq_kind == 2 || d.cq_kind == 2) n_db_bad_val++;
      if ((d.sq_touch && d.sq_ok) || (d.cq_touch && d.cq_ok)) n_db_ok++;
    end

    // Status bits
    if (m_state != StWaitAck && next_state == StWaitAck && !flr) m_en_evt = 1;
    else if (w1c_en) m_en_evt = 0;
    if (shn_start && !flr) m_shn_evt = 1;
    else if (w1c_shn) m_shn_evt = 0;
    if (w1c_ovf && !(m_evt_pending && !evt_push_ok && !clr)) m_ovf = 0;

    // Controller registers
    if (next_state == StWaitAck && m_state != StWaitAck) begin
      logic [31:0] cc_use;
      cc_use = cc_new;
      m_check[0] = (cc_use[6:4] != 0);
      m_check[1] = (cc_use[10:7] != 0);
      m_check[2] = (cc_use[13:11] > 1);
      m_check[3] = (m_aqa[11:0] == 0) || (m_aqa[27:16] == 0);
    end
    if (m_state == StAdmin && next_state == StReady) m_rdy = 1;
    if (m_state == StWaitAck && next_state == StFailed) m_cfs = 1;
    if (m_state == StDrain && drain_done) begin
      m_rdy  = 0;
      m_cfs  = 0;
      m_shst = 0;
    end else if (shn_start) m_shst = 1;
    else if (shn_done && m_shst == 1) m_shst = 2;
    m_cc = cc_new;
    if (admin_load) m_admin_sent = 1;
    else if (clr || m_state != StAdmin) m_admin_sent = 0;
    m_state = next_state;

    // Config channels
    // A delete keeps the SQ pointers for completions still in flight
    if (sq_apply) begin
      m_sq_en[sq_cfg.qid] = sq_cfg.create;
      if (sq_cfg.create) begin
        m_sq_tail[sq_cfg.qid] = 0;
        m_sq_head[sq_cfg.qid] = 0;
        m_sq_size[sq_cfg.qid] = sq_cfg.qsize;
      end
      m_sq_valid = 0;
    end
    if (cq_apply) begin
      m_cq_en[cq_cfg.qid] = cq_cfg.create;
      m_cq_head[cq_cfg.qid] = 0;
      m_cq_tail[cq_cfg.qid] = 0;
      m_cq_size[cq_cfg.qid] = cq_cfg.qsize;
      m_cq_valid = 0;
    end
    if (admin_load) begin
      m_sq_valid = 1;
      m_cq_valid = 1;
      m_sq_exp   = '{1'b1, 8'd0, m_asq[63:12], 16'(m_aqa[11:0]), 8'd0, 8'd0, 1'b0, 2'd0};
      m_cq_exp   = '{1'b1, 8'd0, m_acq[63:12], 16'(m_aqa[27:16]), 8'd0, 8'd0, 1'b1, 2'd0};
    end
    if (qop) begin
      m_qop_err = !qop_ok;
      m_qop_reason = qop_reason;
    end
    if (qop_ok) begin
      case (qop_cmd)
        1: begin
          m_sq_live[m_qop_qid] = 1;
          m_sq_cq[m_qop_qid]   = int'(m_qop_attr[7:0]);
        end
        2: m_sq_live[m_qop_qid] = 0;
        3: m_cq_live[m_qop_qid] = 1;
        4: m_cq_live[m_qop_qid] = 0;
        default: ;
      endcase
    end
    if (qop_ok) begin
      kh_qcfg_t c;
      c.create = (qop_cmd == 1) || (qop_cmd == 3);
      c.qid = m_qop_qid;
      c.base_pfn = {m_qop_base_hi, m_qop_base_lo[31:12]};
      c.qsize = m_qop_size;
      c.cqid = m_qop_attr[7:0];
      c.vector = m_qop_attr[15:8];
      c.ien = m_qop_attr[16];
      c.prio = m_qop_attr[18:17];
      if (qop_cmd <= 2) begin
        m_sq_valid = 1;
        m_sq_exp   = c;
      end else begin
        m_cq_valid = 1;
        m_cq_exp   = c;
      end
    end

    // Pointer writes from the units and the host, one cycle after they are
    // taken. A config of the queue in the cycle they are taken kills them, and
    // so does a create, or any CQ config, in the cycle they land.
    if (!clr) begin
      if (p_db.valid && d.sq_touch && d.sq_ok && !p_db.sq_kill &&
          !(sq_apply && sq_cfg.create && sq_cfg.qid == p_db.q)) begin
        m_sq_tail[p_db.q] = d.sq_new;
      end
      if (p_db.valid && d.cq_touch && d.cq_ok && !p_db.cq_kill &&
          !(cq_apply && cq_cfg.qid == p_db.q)) begin
        m_cq_head[p_db.q] = d.cq_new;
      end
      if (p_hw.valid && !p_hw.kill && !(sq_apply && sq_cfg.create && sq_cfg.qid == p_hw.q)) begin
        m_sq_head[p_hw.q] = p_hw.ptr;
        n_head_wr++;
      end
      if (p_tw.valid && !p_tw.kill && !(cq_apply && cq_cfg.qid == p_tw.q)) begin
        m_cq_tail[p_tw.q] = p_tw.ptr;
        n_tail_wr++;
      end
    end

    // Take this cycle's operations into the pipeline
    p_db.valid = db_valid && !clr && (held.strb != 0);
    if (db_valid) begin
      p_db.q = db_q;
      p_db.data = held.data;
      p_db.strb = held.strb;
      p_db.sq_en = pre_sq_en;
      p_db.cq_en = pre_cq_en;
      p_db.sq_kill = sq_apply && sq_cfg.qid == db_q;
      p_db.cq_kill = cq_apply && cq_cfg.qid == db_q;
    end
    p_hw = '{
        sq_head_wr.valid && !clr,
        int'(sq_head_wr.qid),
        int'(sq_head_wr.ptr),
        sq_apply && sq_cfg.qid == sq_head_wr.qid
    };
    p_tw = '{
        cq_tail_wr.valid && !clr,
        int'(cq_tail_wr.qid),
        int'(cq_tail_wr.ptr),
        cq_apply && cq_cfg.qid == cq_tail_wr.qid
    };

    // Clear from kh_pm
    if (clr) begin
      n_clr++;
      clear_queues();
      m_sq_valid = 0;
      m_cq_valid = 0;
      m_qop_err = 0;
      m_qop_reason = 0;
      foreach (m_sq_live[q]) begin
        m_sq_live[q] = 0;
        m_cq_live[q] = 0;
      end
      m_en_evt = 0;
      m_shn_evt = 0;
      m_ovf = 0;
      m_evt_fifo.delete();
      m_evt_pending = 0;
    end
    if (flr) begin
      // A read in flight may sample the registers on either side of the FLR
      foreach (exp_r[i]) if (!exp_r[i].from_msix) exp_r[i].settled = 0;
      n_flr++;
      m_cc = 0;
      m_aqa = 0;
      m_asq = 0;
      m_acq = 0;
      m_rdy = 0;
      m_cfs = 0;
      m_shst = 0;
      m_state = StOff;
      m_check = 0;
      m_admin_sent = 0;
    end
    refresh_flags();
    m_irq = next_irq;
  endtask

  // Read ports against the state before the edge
  // Every read is registered, so compare the values of the queues named a
  // cycle ago. The free count comes one cycle later still.
  task automatic check_read_ports();
    int q;
    if (sq_exp_valid && (sq_rd_tail !== sq_exp_tail || sq_rd_head !== sq_exp_head)) begin
      fail($sformatf("sq_rd port q%0d", sq_exp_qid));
    end
    if (cq_exp_valid && (cq_rd_head !== cq_exp_head || cq_rd_tail !== cq_exp_tail)) begin
      fail($sformatf("cq_rd port q%0d", cq_exp_qid));
    end
    if (sqhd_exp_valid && sqhd !== sqhd_exp) fail("sqhd port");
    if (free_exp_valid && cq_free !== free_exp) begin
      fail($sformatf("cq_free q%0d %0d expected %0d", free_exp_qid, cq_free, free_exp));
    end
    q = sq_rd_qid;
    sq_exp_valid = q < NumQ;
    sq_exp_qid = q;
    sq_exp_tail = sq_exp_valid ? 16'(m_sq_tail[q]) : '0;
    sq_exp_head = sq_exp_valid ? 16'(m_sq_head[q]) : '0;
    q = cq_rd_qid;
    cq_exp_valid = q < NumQ;
    cq_exp_qid = q;
    cq_exp_head = cq_exp_valid ? 16'(m_cq_head[q]) : '0;
    cq_exp_tail = cq_exp_valid ? 16'(m_cq_tail[q]) : '0;
    q = sqhd_qid;
    sqhd_exp_valid = q < NumQ;
    sqhd_exp = sqhd_exp_valid ? 16'(m_sq_head[q]) : '0;
    free_exp_valid = free_pipe_valid;
    free_exp_qid = free_pipe_qid;
    free_exp = free_pipe;
    q = cq_free_qid;
    free_pipe_valid = q < NumQ && m_cq_en[q];
    free_pipe_qid = q;
    free_pipe = free_pipe_valid ? 16'(cq_free_count(q)) : '0;

    // Take the firmware view for the next cycle
    for (int i = 0; i < 4; i++) fw_ptr_prev[i] = fw_ptr_now[i];
    q = m_ptr_qid;
    for (int i = 0; i < 4; i++) fw_ptr_now[i] = '0;
    if (q < NumQ) begin
      fw_ptr_now[0] = {16'(m_sq_head[q]), 16'(m_sq_tail[q])};
      fw_ptr_now[1] = {16'(m_cq_tail[q]), 16'(m_cq_head[q])};
      fw_ptr_now[2] = {16'(m_cq_size[q]), 16'(m_sq_size[q])};
      fw_ptr_now[3] = {30'h0, m_cq_en[q], m_sq_en[q]};
    end
  endtask

  // ==========================================================================
  // Drivers
  // ==========================================================================

  always @(negedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "tb_kh_regs: watchdog expired at cycle %0d", cycle);
  end

  // Host AXI master, response readies and unit models
  // Drivers run after the test thread and the kh_pm model in each cycle.
  always @(negedge clk) begin
    #2;
    if (!rst_n) begin
      bar_req <= '0;
      sq_cfg_ready <= 0;
      cq_cfg_ready <= 0;
      sq_head_wr <= '0;
      cq_tail_wr <= '0;
      force_hw = '0;
      force_tw = '0;
      w_beat   = 0;
      for (int w = 1; w < 8; w++) win_ans[w].delete();
      msix_ans.delete();
      msix_rd_log.delete();
      aw_pend.delete();
      w_pend.delete();
      ar_pend.delete();
      outstanding = 0;
    end else begin
      drive_host();
      drive_units();
    end
  end

  task automatic drive_host();
    bar_req_t r;
    r = bar_req;

    // AW
    if (aw_fire) begin
      r.aw_valid = 0;
      void'(aw_pend.pop_front());
    end
    if (!r.aw_valid && aw_pend.size() > 0 && $urandom_range(99) >= gap_pct) begin
      r.aw_valid = 1;
      r.aw.id = aw_pend[0].id;
      r.aw.addr = aw_pend[0].addr;
      r.aw.len = 8'(aw_pend[0].len);
      r.aw.size = 3'(aw_pend[0].size);
      r.aw.burst = 2'(aw_pend[0].burst);
    end

    // W, which may run ahead of its AW
    if (w_fire) begin
      r.w_valid = 0;
      w_beat++;
      if (w_beat > w_pend[0].len) begin
        void'(w_pend.pop_front());
        w_beat = 0;
      end
    end
    if (!r.w_valid && w_pend.size() > 0 && $urandom_range(99) >= gap_pct) begin
      r.w_valid = 1;
      r.w.data  = w_pend[0].data[w_beat];
      r.w.strb  = w_pend[0].strb[w_beat];
      r.w.last  = (w_beat == w_pend[0].len);
    end

    // AR
    if (ar_fire) begin
      r.ar_valid = 0;
      void'(ar_pend.pop_front());
    end
    if (!r.ar_valid && ar_pend.size() > 0 && $urandom_range(99) >= gap_pct) begin
      r.ar_valid = 1;
      r.ar.id = ar_pend[0].id;
      r.ar.addr = ar_pend[0].addr;
      r.ar.len = 8'(ar_pend[0].len);
      r.ar.size = 3'(ar_pend[0].size);
      r.ar.burst = 2'(ar_pend[0].burst);
    end

    r.b_ready = ($urandom_range(99) >= bp_pct);
    r.r_ready = ($urandom_range(99) >= bp_pct);
    bar_req <= r;
  endtask

  task automatic drive_units();
    kh_ptr_wr_t hw;
    kh_ptr_wr_t tw;

    // Config takers
    sq_cfg_ready <= ($urandom_range(99) >= bp_pct);
    cq_cfg_ready <= ($urandom_range(99) >= bp_pct);

    // kh_sqarb consumes entries and kh_cpl reserves tails. Each queue is left
    // alone for two cycles after a write, as the units mask it until the
    // pointer file shows the write.
    hw = '0;
    tw = '0;
    for (int q = 0; q < NumQ; q++) begin
      head_wr_prev[q] = head_wr_last[q];
      tail_wr_prev[q] = tail_wr_last[q];
      head_wr_last[q] = sq_head_wr.valid && sq_head_wr.qid == q;
      tail_wr_last[q] = cq_tail_wr.valid && cq_tail_wr.qid == q;
    end
    if (unit_traffic && $urandom_range(2) == 0) begin
      int q;
      q = $urandom_range(NumQ - 1);
      if (m_nonempty[q] && !head_wr_last[q] && !head_wr_prev[q]) begin
        int entries;
        int span;
        entries = m_sq_size[q] + 1;
        span = (m_sq_tail[q] - m_sq_head[q] + entries) % entries;
        hw.valid = 1;
        hw.qid = 8'(q);
        hw.ptr = 16'((m_sq_head[q] + 1 + $urandom_range(span - 1)) % entries);
      end
    end
    if (unit_traffic && $urandom_range(2) == 0) begin
      int q;
      q = $urandom_range(NumQ - 1);
      if (m_room[q] && !tail_wr_last[q] && !tail_wr_prev[q]) begin
        int entries;
        int free;
        int k;
        entries = m_cq_size[q] + 1;
        free = cq_free_count(q);
        k = 1 + $urandom_range(((free < 8) ? free : 8) - 1);
        tw.valid = 1;
        tw.qid = 8'(q);
        tw.ptr = 16'((m_cq_tail[q] + k) % entries);
      end
    end
    if (force_hw.valid) hw = force_hw;
    if (force_tw.valid) tw = force_tw;
    force_hw = '0;
    force_tw = '0;
    sq_head_wr <= hw;
    cq_tail_wr <= tw;

    // Read port addresses
    sq_rd_qid <= 8'($urandom_range(NumQ - 1));
    cq_rd_qid <= 8'($urandom_range(NumQ - 1));
    sqhd_qid <= 8'($urandom_range(NumQ - 1));
    cq_free_qid <= 8'($urandom_range(NumQ - 1));
  endtask

  // kh_irq and the window units 1..7: random ready, in-order answers after a
  // delay. A unit being cleared takes nothing.
  always @(negedge clk) begin
    kh_msix_rsp_t m;
    #3;
    m.ready  = ($urandom_range(99) >= bp_pct) && !clr && rst_n;
    m.rvalid = (msix_ans.size() > 0) && (msix_ans[0].due <= cycle);
    m.rdata  = (m.rvalid && msix_ans[0].read) ? msix_ans[0].data : 64'hx;
    if (m.rvalid && !msix_ans[0].read) m.rdata = '0;
    msix_rsp <= m;
    for (int w = 1; w < 8; w++) begin
      kh_rb_rsp_t s;
      s.ready = ($urandom_range(99) >= bp_pct) && (w == 7 || !clr) && rst_n;
      s.rvalid = (win_ans[w].size() > 0) && (win_ans[w][0].due <= cycle);
      s.rdata = s.rvalid ? win_ans[w][0].rdata : 32'hx;
      s.err = s.rvalid ? win_ans[w][0].err : 1'bx;
      win_rsp[w] <= s;
    end
  end

  // Window request taken or answered at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int w = 1; w < 8; w++) begin
        if (win_rsp[w].rvalid) begin
          win_last_rdata = win_rsp[w].rdata;
          win_last_err   = win_rsp[w].err;
          void'(win_ans[w].pop_front());
        end
        if (win_req[w].valid && win_rsp[w].ready) begin
          win_ans_t a;
          int idx;
          if (!(apb_req.psel && apb_addr[15:12] == 4'(w)))
            fail("window request without an APB access");
          if (win_req[w].addr !== apb_addr[11:0] || win_req[w].write !== apb_write ||
              (apb_write && (win_req[w].wdata !== apb_wdata || win_req[w].wstrb !== apb_strb)) ||
              (!apb_write && win_req[w].wstrb !== 0)) begin
            fail("forwarded window request");
          end
          idx = win_req[w].addr[11:2];
          a.err = win_req[w].addr[11];
          a.rdata = 0;
          if (!a.err) begin
            if (win_req[w].write) begin
              win_mem[w][idx] = merge(win_mem[w][idx], win_req[w].wdata, win_req[w].wstrb);
            end else begin
              a.rdata = win_mem[w][idx];
            end
          end
          a.due = cycle + 1 +
              (slow_units ? 100 : ($urandom_range(3) == 0) ? $urandom_range(12) : 0);
          win_ans[w].push_back(a);
          n_win++;
        end
      end

      // A cleared unit forgets answers it has not given; kh_pm is never cleared
      if (clr) begin
        for (int w = 1; w < 7; w++) begin
          if (win_ans[w].size() > 0) begin
            n_win_abort++;
            win_last_rdata = 0;
            win_last_err   = 1;
          end
          win_ans[w].delete();
        end
      end
    end
  end

  bit flr_pulse;

  // Clear timed from the next W handshake at the port
  // clr_after_w is the number of cycles from the handshake to the clear (1 is
  // the next cycle). clr_after_w_flr selects an FLR clear, otherwise the clear
  // ends a controller reset drain.
  int clr_after_w = 0;
  bit clr_after_w_flr;
  int clr_after_w_count = -1;
  int w_hs_cycle = -1;
  int timed_clr_cycle = -1;
  int msix_wr_take_cycle = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      clr_after_w = 0;
      clr_after_w_count = -1;
    end else begin
      if (clr) timed_clr_cycle = int'(cycle);
      if (msix_req.valid && msix_rsp.ready && msix_req.write) msix_wr_take_cycle = int'(cycle);
      if (clr_after_w > 0 && clr_after_w_count < 0 && bar_req.w_valid && bar_rsp.w_ready) begin
        w_hs_cycle = int'(cycle);
        clr_after_w_count = clr_after_w - 1;
      end else if (clr_after_w_count > 0) begin
        clr_after_w_count--;
      end
      // Request the clear for the next rising edge
      if (clr_after_w_count == 0) begin
        if (clr_after_w_flr) begin
          flr_pulse = 1;
        end else begin
          drain_auto = 1;
          drain_wait = 1;
        end
        clr_after_w = 0;
        clr_after_w_count = -1;
      end
    end
  end

  // kh_pm model: answers a drain request after a delay with a clear and done
  always @(negedge clk) begin
    #1;
    if (!rst_n) begin
      clr <= 0;
      pm_ctl <= '0;
      drain_done <= 0;
      drain_wait = -1;
    end else begin
      clr <= 0;
      pm_ctl.flr <= 0;
      drain_done <= 0;
      if (flr_pulse) begin
        clr <= 1;
        pm_ctl.flr <= 1;
        flr_pulse = 0;
      end else if (drain_auto && drain_req && !drain_done) begin
        if (drain_wait < 0) drain_wait = 2 + $urandom_range(40);
        else if (drain_wait == 1) begin
          clr <= 1;
          pm_ctl.drain <= 1;
          drain_wait = 0;
        end else if (drain_wait == 0) begin
          drain_done   <= 1;
          pm_ctl.drain <= 0;
          drain_wait = -1;
        end else drain_wait--;
      end
    end
  end

  // ==========================================================================
  // Test helpers
  // ==========================================================================

  task automatic do_reset(input int cycles);
    rst_n   = 0;
    apb_req = '0;
    win_irq = '0;
    tick(cycles);
    rst_n = 1;
  endtask

  // Queue a host transaction
  task automatic bar_issue(input bit write, input logic [15:0] addr, input int len, input int size,
                           input int burst, input logic [63:0] data[$], input logic [7:0] strb[$]);
    txn_t t;
    t.write = write;
    t.id = next_id++;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.data = data;
    t.strb = strb;
    outstanding++;
    if (write) begin
      aw_pend.push_back(t);
      w_pend.push_back(t);
    end else begin
      ar_pend.push_back(t);
    end
  endtask

  task automatic bar_wait(input int limit = 20000);
    int n;
    n = 0;
    while (outstanding != 0 && rst_n) begin
      tick();
      n++;
      if (n > limit) fail("host transactions did not complete");
    end
  endtask

  // Single 32-bit register write, lanes from the address
  task automatic bar_wr32(input logic [15:0] addr, input logic [31:0] value);
    logic [63:0] d[$];
    logic [ 7:0] s[$];
    d.push_back(addr[2] ? {value, 32'h0} : {32'h0, value});
    s.push_back(addr[2] ? 8'hf0 : 8'h0f);
    bar_issue(1, addr, 0, 2, 1, d, s);
  endtask

  task automatic bar_wr64(input logic [15:0] addr, input logic [63:0] value);
    logic [63:0] d[$];
    logic [ 7:0] s[$];
    d.push_back(value);
    s.push_back(8'hff);
    bar_issue(1, addr, 0, 3, 1, d, s);
  endtask

  task automatic bar_rd(input logic [15:0] addr, input int len, input int size, input int burst);
    logic [63:0] d[$];
    logic [ 7:0] s[$];
    bar_issue(0, addr, len, size, burst, d, s);
  endtask

  // One APB transfer, checked against the model or the window unit
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, input logic [3:0] strb = 4'hf);
    apb_addr = addr;
    apb_write = write;
    apb_wdata = wdata;
    apb_strb = write ? strb : 4'h0;
    apb_req.paddr = addr;
    apb_req.pwrite = write;
    apb_req.pwdata = wdata;
    apb_req.pstrb = apb_strb;
    apb_req.pprot = 3'b000;
    apb_req.psel = 1;
    apb_req.penable = 0;
    tick();
    apb_req.penable = 1;
    do tick(); while (!apb_rsp.pready && rst_n);

    // A reset ends the transfer without an answer
    if (!rst_n) begin
      rdata   = '0;
      apb_req = '0;
      return;
    end
    rdata = apb_rsp.prdata;
    if (m_apb_forward) begin
      if (apb_rsp.pslverr !== win_last_err || (!write && !win_last_err && rdata !== win_last_rdata)) begin
        fail($sformatf(
             "APB %h forwarded answer %h/%b expected %h/%b",
             addr,
             rdata,
             apb_rsp.pslverr,
             win_last_rdata,
             win_last_err
             ));
      end
    end else if (apb_rsp.pslverr !== m_apb_err || rdata !== m_apb_rdata) begin
      fail(
          $sformatf(
          "APB %h answer %h/%b expected %h/%b", addr, rdata, apb_rsp.pslverr, m_apb_rdata, m_apb_err
          ));
    end
    tick();
    apb_req.psel = 0;
    apb_req.penable = 0;
  endtask

  task automatic fw_wr(input logic [15:0] addr, input logic [31:0] value);
    logic [31:0] unused;
    apb(1, addr, value, unused);
  endtask

  task automatic fw_rd(input logic [15:0] addr, output logic [31:0] value);
    apb(0, addr, 0, value);
  endtask

  // Read a BAR register through the host port and return its value
  task automatic bar_peek(input logic [15:0] addr, output logic [63:0] value);
    bar_wait();
    bar_rd(addr, 0, 3, 1);
    bar_wait();
    value = last_r_data;
  endtask

  task automatic wait_state(input int st, input int limit = 2000);
    int n;
    n = 0;
    while (m_state != st) begin
      tick();
      if (++n > limit) fail($sformatf("controller never reached state %0d", st));
    end
  endtask

  // Enable the controller with the admin queues given
  task automatic enable_ctrl(input int asqs, input int acqs, input bit accept);
    logic [31:0] v;
    bar_wr32(16'h0024, {4'h0, 12'(acqs), 4'h0, 12'(asqs)});
    bar_wr64(16'h0028, 64'h0000_1234_5678_9000);
    bar_wr64(16'h0030, 64'h0000_0abc_def0_1000);
    bar_wr32(16'h0014, 32'h0046_0001);
    bar_wait();
    wait_state(StWaitAck);
    fw_rd(FwIrqStatus, v);
    if (!v[0]) fail("no enable event");
    fw_rd(FwCtrlStatus, v);
    fw_wr(FwIrqStatus, 32'h1);
    fw_wr(FwCtrlAck, accept ? 32'h1 : 32'h2);
    if (accept) wait_state(StReady);
    else wait_state(StFailed);
  endtask

  // Create an I/O queue pair through the firmware window
  task automatic create_pair(input int q, input int sq_size, input int cq_size);
    logic [31:0] v;
    int n;
    fw_wr(FwQopQid, q);
    fw_wr(FwQopBaseLo, 32'(q) << 12);
    fw_wr(FwQopBaseHi, 32'h1);
    fw_wr(FwQopSize, cq_size);
    fw_wr(FwQopAttr, {13'h0, 2'(q % 4), 1'b1, 8'(q), 8'(q)});
    fw_wr(FwQopCmd, 3);
    n = 0;
    do begin
      fw_rd(FwQopStatus, v);
      if (++n > 100) fail("queue create stuck");
    end while (v[0]);
    if (v[1]) fail("CQ create refused");
    fw_wr(FwQopSize, sq_size);
    fw_wr(FwQopCmd, 1);
    n = 0;
    do begin
      fw_rd(FwQopStatus, v);
      if (++n > 100) fail("queue create stuck");
    end while (v[0]);
    if (v[1]) fail("SQ create refused");
  endtask

  // Random doorbell beats, mostly legal
  task automatic random_doorbells(input int count, input int bad_pct);
    for (int i = 0; i < count; i++) begin
      logic [63:0] d[$];
      logic [7:0] s[$];
      int q;
      int len;
      int kind;
      q   = ($urandom_range(9) == 0) ? $urandom_range(NumQ + 3) : pick_enabled_queue();
      len = ($urandom_range(7) == 0) ? $urandom_range(3) : 0;
      for (int n = 0; n <= len; n++) begin
        int qq;
        int sq_v;
        int cq_v;
        logic [7:0] st;
        qq   = q + n;
        sq_v = 0;
        cq_v = 0;
        if (qq < NumQ) begin
          if ($urandom_range(99) < bad_pct) sq_v = m_sq_size[qq] + 1 + $urandom_range(3);
          else sq_v = $urandom_range(m_sq_size[qq]);
          if ($urandom_range(99) < bad_pct) cq_v = $urandom_range(m_cq_size[qq] + 2);
          else begin
            int entries;
            int posted;
            entries = m_cq_size[qq] + 1;
            posted = (m_cq_tail[qq] - m_cq_head[qq] + entries) % entries;
            cq_v = (m_cq_head[qq] + $urandom_range(posted)) % entries;
          end
        end
        kind = $urandom_range(9);
        case (kind)
          0, 1, 2: st = 8'h0f;
          3, 4, 5: st = 8'hf0;
          6, 7: st = 8'hff;
          8: st = 8'(1 << $urandom_range(7));
          default: st = 8'($urandom_range(255));
        endcase
        d.push_back({16'($urandom_range(3) == 0 ? $urandom : 0), 16'(cq_v), 16'(0), 16'(sq_v)});
        s.push_back(st);
      end
      bar_issue(1, 16'h1000 + 16'(8 * q), len, 3, 1, d, s);
      if ($urandom_range(3) == 0) bar_wait();
      else repeat ($urandom_range(2)) tick();
    end
  endtask

  function automatic int pick_enabled_queue();
    for (int tries = 0; tries < 20; tries++) begin
      int q;
      q = $urandom_range(NumQ - 1);
      if (m_sq_en[q] || m_cq_en[q]) return q;
    end
    return 0;
  endfunction

  // Firmware drains the doorbell events it can see
  task automatic drain_events(input int max);
    logic [31:0] v;
    for (int i = 0; i < max; i++) begin
      fw_rd(FwDbEvt, v);
      if (!v[31]) break;
      fw_rd(FwDbEvtValue, v);
      fw_wr(FwDbEvtPop, 1);
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_reset_values();
    logic [63:0] v;
    logic [31:0] f;
    $display("[%0d] reset values and read-only registers", cycle);
    bar_rd(16'h0000, 7, 3, 1);
    bar_wait();
    bar_peek(16'h0000, v);
    if (v != 64'h0000_0020_1403_ffff) fail($sformatf("CAP %h", v));
    bar_wr64(16'h0000, '1);
    bar_wr64(16'h0008, '1);
    bar_wr32(16'h0010, '1);
    bar_wr32(16'h0020, '1);
    bar_wr32(16'h001c, '1);
    bar_wr64(16'h0f00, '1);
    bar_wr64(16'h5000, '1);
    bar_wr64(16'hfff8, '1);
    bar_wait();
    bar_rd(16'h0000, 15, 3, 1);
    bar_rd(16'h0f00, 1, 3, 1);
    bar_rd(16'h5000, 0, 3, 1);
    bar_rd(16'h1000, 3, 3, 1);
    bar_wait();
    fw_rd(FwId, f);
    fw_rd(FwCtrlStatus, f);
    fw_rd(16'h0ffc, f);
    fw_rd(16'h8000, f);
    fw_rd(16'hf004, f);
  endtask

  task automatic test_bursts();
    $display("[%0d] bursts, sizes and strobes", cycle);

    // Byte strobes on the admin registers
    for (int i = 0; i < 40; i++) begin
      logic [63:0] d[$];
      logic [ 7:0] s[$];
      d.push_back({$urandom, $urandom});
      s.push_back(8'($urandom_range(255)));
      bar_issue(1, 16'h0020 + 16'(8 * $urandom_range(2)), 0, 3, 1, d, s);
      if ($urandom_range(1)) bar_rd(16'h0020, 2, 3, 1);
    end
    bar_wait();

    // INCR, FIXED and WRAP bursts, 4 and 8 byte beats, over registers and holes
    for (int i = 0; i < 60; i++) begin
      logic [63:0] d[$];
      logic [7:0] s[$];
      int burst;
      int size;
      int len;
      logic [15:0] addr;
      burst = $urandom_range(2);
      size  = 2 + $urandom_range(1);
      len   = (burst == 2) ? (1 << $urandom_range(1, 3)) - 1 : $urandom_range(9);
      addr  = 16'(8 * $urandom_range(10)) + (size == 2 ? 16'(4 * $urandom_range(1)) : 0);
      if ($urandom_range(3) == 0) addr = 16'h0fc0 + 16'(8 * $urandom_range(6));
      for (int n = 0; n <= len; n++) begin
        logic [15:0] a;
        logic [ 7:0] st;
        a = beat_addr(addr, size, burst, len, n);
        d.push_back({$urandom, $urandom});
        st = (size == 3) ? 8'($urandom_range(255)) : (a[2] ? 8'hf0 : 8'h0f);
        if (a[15:3] == 13'h2 && $urandom_range(1)) st = st & 8'h0f;
        s.push_back(st);
      end
      if ($urandom_range(1)) bar_issue(1, addr, len, size, burst, d, s);
      else bar_issue(0, addr, len, size, burst, d, s);
    end
    bar_wait();

    // Leave CC clear so the controller stays off
    bar_wr64(16'h0010, 64'h0);
    bar_wait();
    wait_state(StOff, 500);
    fw_wr(FwIrqStatus, 32'h3);
  endtask

  task automatic test_msix();
    $display("[%0d] MSI-X table and PBA forwarding", cycle);
    for (int i = 0; i < 150; i++) begin
      logic [63:0] d[$];
      logic [7:0] s[$];
      int len;
      logic [15:0] base;
      len = $urandom_range(3);
      case ($urandom_range(
          3
      ))
        0: base = 16'h3000 + 16'(8 * $urandom_range(PbaWords));
        1: base = 16'h2000 + 16'(16 * Vectors) - 16'h10 + 16'(8 * $urandom_range(2));
        default: base = 16'h2000 + 16'(8 * $urandom_range(2 * Vectors - 1));
      endcase
      for (int n = 0; n <= len; n++) begin
        d.push_back({$urandom, $urandom});
        s.push_back(($urandom_range(3) == 0) ? 8'($urandom_range(255)) : 8'hff);
      end
      bar_issue($urandom_range(1), base, len, 3, 1, d, s);
      if ($urandom_range(4) == 0) bar_wait();
    end
    bar_wait();
  endtask

  task automatic test_enable_refuse();
    logic [63:0] v;
    logic [31:0] f;
    $display("[%0d] enable refused by firmware, then a bad configuration", cycle);
    enable_ctrl(15, 15, 0);
    bar_peek(16'h0018, v);
    if (v[33:32] != 2'b10) fail($sformatf("CSTS after refuse %h", v[63:32]));
    if (fetch_en) fail("fetch enabled after refuse");
    bar_wr32(16'h0014, 32'h0046_0000);
    bar_wait();
    wait_state(StOff, 500);
    bar_peek(16'h0018, v);
    if (v[63:32] != 0) fail("CSTS after disable of a refused controller");

    // MPS 8 KiB and AMS vendor specific fail the checks, accept is refused
    bar_wr32(16'h0014, 32'h0046_3881);
    bar_wait();
    wait_state(StWaitAck);
    fw_rd(FwCtrlStatus, f);
    if (f[7:4] != 4'b0110) fail($sformatf("check bits %b", f[7:4]));
    fw_wr(FwCtrlAck, 1);
    wait_state(StFailed);
    bar_wr32(16'h0014, 32'h0);
    bar_wait();
    wait_state(StOff, 500);
    fw_wr(FwIrqStatus, 32'h3);
  endtask

  task automatic test_enable_accept();
    logic [63:0] v;
    $display("[%0d] enable accepted, admin queues sent", cycle);
    enable_ctrl(31, 63, 1);
    bar_peek(16'h0018, v);
    if (v[33:32] != 2'b01) fail("CSTS.RDY not set");
    if (!fetch_en) fail("fetch not enabled");
    if (!m_sq_en[0] || !m_cq_en[0] || m_sq_size[0] != 31 || m_cq_size[0] != 63)
      fail("admin queues");
  endtask

  // Every queue gets a doorbell write of each kind
  task automatic test_doorbells_all_queues();
    $display("[%0d] doorbells on every queue", cycle);
    for (int q = 1; q < NumQ; q += 1) begin
      if (q % 3 != 0) create_pair(q, 3 + (q % 50), 2 + (q % 40));
    end
    create_pair(NumQ - 1, 16'hfffe, 16'hffff);
    for (int q = 0; q < NumQ; q++) begin
      bar_wr32(16'h1000 + 16'(8 * q), 32'(m_sq_size[q] > 0 ? 1 : 0));
      bar_wr32(16'h1000 + 16'(8 * q), 32'(m_sq_size[q] + 1));
      bar_wr32(16'h1004 + 16'(8 * q), 32'h0);
      bar_wr32(16'h1004 + 16'(8 * q), 32'h1);
      bar_wait();
      drain_events(4);
    end
    drain_events(EvtDepth + 1);
  endtask

  // Doorbell raises sq_nonempty in the cycle after its W handshake
  task automatic test_doorbell_latency();
    int q;
    int wait_cycles;
    $display("[%0d] doorbell to nonempty latency", cycle);
    unit_traffic = 0;
    tick(4);
    q = 5;
    if (!m_sq_en[q]) create_pair(q, 20, 20);

    // Empty the queue first, so that the flag has to rise
    bar_wr32(16'h1000 + 16'(8 * q), 32'(m_sq_head[q]));
    bar_wait();
    tick(2);
    if (sq_nonempty[q]) fail("SQ not empty before the latency doorbell");
    bar_wr32(16'h1000 + 16'(8 * q), 32'((m_sq_head[q] + 3) % (m_sq_size[q] + 1)));

    // Count from the port handshake to the flag
    // The beat waits one cycle in the intake, and kh_sqarb adds one more
    // toward the 4-cycle doorbell target.
    do tick(); while (!w_fire);
    wait_cycles = 1;
    while (!sq_nonempty[q] && wait_cycles < 8) begin
      tick();
      wait_cycles++;
    end
    $display("[%0d] sq_nonempty high %0d cycles after the W handshake", cycle, wait_cycles);
    if (wait_cycles > 3) fail("sq_nonempty not high three cycles after the W handshake");
    bar_wait();
    unit_traffic = 1;
  endtask

  // Ring an SQ tail doorbell and return in the cycle the engine takes it
  task automatic ring_sq_taken(input int q, input int tail);
    bar_wr32(16'h1000 + 16'(8 * q), 32'(tail));
    do tick(); while (!w_fire);
  endtask

  // Count the cycles from the W handshake until an SQ flag is high
  task automatic flag_latency(input int q, output int wait_cycles);
    wait_cycles = 1;
    while (!sq_nonempty[q] && wait_cycles < 8) begin
      tick();
      wait_cycles++;
    end
  endtask

  // A doorbell meets a head write of the same SQ and of another SQ, in the
  // cycle it is taken and in the cycle after, and a CQ head doorbell meets a
  // tail write of its CQ. Both writes must land, the flags must follow the
  // pointers (the model checks them every cycle) and the flag of the rung SQ
  // must be high three cycles after the W handshake, so that kh_sqarb's
  // request comes within four.
  task automatic test_doorbell_collision();
    int q;
    int r;
    int t;
    int wait_cycles;
    int worst;
    $display("[%0d] doorbell against head and tail writes", cycle);
    unit_traffic = 0;
    tick(4);
    q = 7;
    r = 8;
    if (!m_sq_en[q]) create_pair(q, 20, 20);
    if (!m_sq_en[r]) create_pair(r, 20, 20);
    worst = 0;
    for (int lag = 0; lag < 2; lag++) begin
      // Another SQ: empty q, give r two entries, then take them as q rings
      bar_wr32(16'h1000 + 16'(8 * q), 32'(m_sq_head[q]));
      bar_wait();
      t = (m_sq_tail[r] + 2) % (m_sq_size[r] + 1);
      bar_wr32(16'h1000 + 16'(8 * r), 32'(t));
      bar_wait();
      tick(3);
      if (sq_nonempty[q] || !sq_nonempty[r]) fail("collision setup flags");
      ring_sq_taken(q, (m_sq_head[q] + 3) % (m_sq_size[q] + 1));
      if (lag == 1) tick();
      force_hw = '{valid: 1'b1, qid: 8'(r), ptr: 16'(t)};
      flag_latency(q, wait_cycles);
      wait_cycles += lag;
      if (wait_cycles > worst) worst = wait_cycles;
      tick(3);
      if (m_sq_head[r] != t || sq_nonempty[r]) fail("head write beside a doorbell lost");

      // Same SQ: take the two entries of q as it rings two more
      t = m_sq_tail[q];
      ring_sq_taken(q, (t + 2) % (m_sq_size[q] + 1));
      if (lag == 1) tick();
      force_hw = '{valid: 1'b1, qid: 8'(q), ptr: 16'(t)};
      tick(3);
      if (m_sq_head[q] != t || m_sq_tail[q] != (t + 2) % (m_sq_size[q] + 1))
        fail("doorbell and head write of one SQ did not both land");
      if (!sq_nonempty[q]) fail("SQ empty after a doorbell merged with its head write");

      // Same SQ, the head write empties it: the flag must fall
      ring_sq_taken(q, (t + 2) % (m_sq_size[q] + 1));
      if (lag == 1) tick();
      force_hw = '{valid: 1'b1, qid: 8'(q), ptr: 16'((t + 2) % (m_sq_size[q] + 1))};
      tick(3);
      if (sq_nonempty[q]) fail("SQ flag high after its head reached the tail");

      // CQ head doorbell against a tail write of the same CQ, from an empty CQ
      bar_wr32(16'h1004 + 16'(8 * q), 32'(m_cq_tail[q]));
      bar_wait();
      tick(3);
      $display("[%0d] CQ %0d head %0d tail %0d size %0d free %0d room %0d", cycle, q, m_cq_head[q],
               m_cq_tail[q], m_cq_size[q], cq_free_count(q), m_room[q]);
      if (cq_free_count(q) < 6) fail("collision case needs six free CQ entries");
      t = (m_cq_tail[q] + 3) % (m_cq_size[q] + 1);
      force_tw = '{valid: 1'b1, qid: 8'(q), ptr: 16'(t)};
      tick(3);
      bar_wr32(16'h1004 + 16'(8 * q), 32'((m_cq_head[q] + 1) % (m_cq_size[q] + 1)));
      do tick(); while (!w_fire);
      if (lag == 1) tick();
      force_tw = '{valid: 1'b1, qid: 8'(q), ptr: 16'((t + 2) % (m_cq_size[q] + 1))};
      tick(3);
      if (m_cq_tail[q] != (t + 2) % (m_cq_size[q] + 1))
        fail("tail write beside a head doorbell lost");
      // Release every reserved entry, so that later phases find room
      bar_wr32(16'h1004 + 16'(8 * q), 32'(m_cq_tail[q]));
      bar_wait();
      tick(3);
    end
    $display("[%0d] doorbell beside head writes: sq_nonempty high %0d cycles after the W handshake",
             cycle, worst);
    if (worst > 3) fail("doorbell beside a head write later than three cycles");
    bar_wait();
    unit_traffic = 1;
  endtask

  // Fill the event queue past its depth so one event is dropped
  task automatic test_event_overflow();
    logic [31:0] v;
    $display("[%0d] doorbell event overflow", cycle);
    drain_events(EvtDepth + 2);
    for (int i = 0; i < EvtDepth + 3; i++) bar_wr32(16'h1000 + 16'(8 * (3 * (i % 40))), 32'hffff);
    bar_wait();
    tick(3);
    fw_rd(FwDbEvtCount, v);
    fw_rd(FwIrqStatus, v);
    if (!v[3]) fail("overflow not flagged");
    fw_wr(FwIrqStatus, 32'h8);
    drain_events(EvtDepth + 2);
  endtask

  task automatic test_random_traffic(input int rounds);
    logic [31:0] v;
    $display("[%0d] random traffic, %0d rounds, bp %0d%%", cycle, rounds, bp_pct);
    for (int r = 0; r < rounds; r++) begin
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: random_doorbells(1 + $urandom_range(6), 15);
        4: drain_events(1 + $urandom_range(3));
        5: begin
          fw_wr(FwPtrQid, $urandom_range(NumQ + 2));
          fw_rd(FwPtrSq + 16'(4 * $urandom_range(3)), v);
        end
        6: begin
          win_irq = 7'($urandom_range(127));
          fw_wr(FwIrqEnable, $urandom);
          fw_rd(FwIrqStatus, v);
        end
        7: begin
          logic [15:0] a;
          a = {1'b0, 3'($urandom_range(1, 7)), 12'(4 * $urandom_range(1023))};
          if ($urandom_range(1)) fw_wr(a, $urandom);
          else fw_rd(a, v);
        end
        8: bar_rd(16'h0000 + 16'(8 * $urandom_range(7)), $urandom_range(3), 3, 1);
        default: begin
          logic [63:0] d[$];
          logic [ 7:0] s[$];
          d.push_back({$urandom, $urandom});
          s.push_back(8'hff);
          bar_issue($urandom_range(1), 16'h2000 + 16'(8 * $urandom_range(2 * Vectors - 1)), 0, 3, 1,
                    d, s);
        end
      endcase
    end
    bar_wait();
  endtask

  // Queue operations that must be refused
  task automatic test_qop_errors();
    logic [31:0] v;
    $display("[%0d] refused queue operations", cycle);
    fw_wr(FwQopQid, 0);
    fw_wr(FwQopCmd, 1);
    fw_rd(FwQopStatus, v);
    if (v[1] != 1) fail("qid 0 accepted");
    fw_wr(FwQopQid, NumQ);
    fw_wr(FwQopCmd, 3);
    fw_rd(FwQopStatus, v);
    if (v[1] != 1) fail("qid past the last queue accepted");
    fw_wr(FwQopQid, 7);
    fw_wr(FwQopCmd, 6);
    fw_rd(FwQopStatus, v);
    if (v[1] != 1) fail("unknown command accepted");
    fw_wr(FwQopAttr, 0);
    fw_wr(FwQopCmd, 1);
    fw_rd(FwQopStatus, v);
    if (v[1] != 1) fail("SQ on the admin CQ accepted");

    // Refusals with their own reasons: an interrupt vector beyond the table,
    // an SQ on a CQ that does not exist, and a CQ that still has an SQ
    fw_wr(FwQopQid, 3);
    fw_wr(FwQopAttr, {13'h0, 2'd0, 1'b1, 8'(Vectors), 8'd0});
    fw_wr(FwQopCmd, 3);
    fw_rd(FwQopStatus, v);
    if (v != 32'h42) fail($sformatf("CQ with vector %0d: status %h", Vectors, v));
    fw_wr(FwQopAttr, {13'h0, 2'd0, 1'b0, 8'd0, 8'd3});
    fw_wr(FwQopCmd, 1);
    fw_rd(FwQopStatus, v);
    if (v != 32'h32) fail($sformatf("SQ on a missing CQ: status %h", v));
    fw_wr(FwQopQid, 7);
    fw_wr(FwQopCmd, 4);
    fw_rd(FwQopStatus, v);
    if (v != 32'h52) fail($sformatf("delete of CQ 7 with SQ 7 bound: status %h", v));

    // A second command while the first is waiting is refused
    sq_cfg_hold = 1;
    fw_wr(FwQopAttr, 32'h7);
    fw_wr(FwQopCmd, 2);
    fw_wr(FwQopCmd, 4);
    fw_rd(FwQopStatus, v);
    if (v != 32'h13) fail($sformatf("busy refusal status %h", v));
    sq_cfg_hold = 0;
    tick(20);
    fw_rd(FwQopStatus, v);
    if (v[0]) fail("still busy");

    // Delete makes further doorbells invalid register events
    drain_events(EvtDepth + 1);
    fw_wr(FwQopQid, 7);
    fw_wr(FwQopCmd, 4);
    tick(20);
    bar_wr32(16'h1000 + 16'(8 * 7), 32'h1);
    bar_wr32(16'h1004 + 16'(8 * 7), 32'h0);
    bar_wait();
    tick(3);
    fw_rd(FwDbEvt, v);
    if (v != {1'b1, 19'h0, 2'd1, 2'd1, 8'd7} && v != {1'b1, 19'h0, 2'd0, 2'd1, 8'd7}) begin
      fail($sformatf("deleted queue event %h", v));
    end
    drain_events(EvtDepth + 1);
  endtask

  // Shutdown notification and completion
  task automatic test_shutdown();
    logic [63:0] v;
    logic [31:0] f;
    $display("[%0d] shutdown", cycle);
    bar_wr32(16'h0014, m_cc | 32'h4000);
    bar_wait();
    tick(2);
    bar_peek(16'h0018, v);
    if (v[35:34] != 2'b01) fail("SHST not in progress");
    if (fetch_en) fail("fetch during shutdown");
    fw_rd(FwIrqStatus, f);
    if (!f[1]) fail("no shutdown event");
    fw_wr(FwCtrlAck, 32'h4);
    bar_peek(16'h0018, v);
    if (v[35:34] != 2'b10) fail("SHST not complete");
    fw_wr(FwIrqStatus, 32'h2);
  endtask

  // Disable with the drain handshake
  task automatic test_disable();
    logic [63:0] v;
    $display("[%0d] disable and drain", cycle);
    drain_auto = 1;
    bar_wr32(16'h0014, m_cc & ~32'h1);
    bar_wait();
    wait_state(StOff, 500);
    bar_peek(16'h0018, v);
    if (v[63:32] != 0) fail("CSTS after disable");
    for (int q = 0; q < NumQ; q++) if (m_sq_en[q] || m_cq_en[q]) fail("queue left enabled");
    bar_peek(16'h0028, v);
    if (v == 0) fail("ASQ lost on controller reset");
  endtask

  // Re-enable while the drain still runs
  task automatic test_enable_during_drain();
    $display("[%0d] enable written during the drain", cycle);
    enable_ctrl(7, 7, 1);
    drain_auto = 0;
    bar_wr32(16'h0014, m_cc & ~32'h1);
    bar_wait();
    wait_state(StDrain);
    bar_wr32(16'h0014, m_cc | 32'h1);
    bar_wait();
    drain_auto = 1;
    wait_state(StWaitAck, 500);
    fw_wr(FwCtrlAck, 1);
    wait_state(StReady);
    fw_wr(FwIrqStatus, 32'h1);
  endtask

  // FLR clear in the middle of traffic returns BAR registers to reset
  task automatic test_flr_mid_traffic();
    logic [63:0] v;
    $display("[%0d] FLR clear under traffic", cycle);
    for (int q = 1; q < 20; q++) if (!m_sq_en[q]) create_pair(q, 30, 30);
    fork
      random_doorbells(30, 10);
      begin
        tick(150 + $urandom_range(100));
        flr_pulse = 1;
        tick(2);
      end
    join
    bar_wait();
    bar_peek(16'h0010, v);
    if (v != 0) fail("CC after FLR");
    bar_peek(16'h0028, v);
    if (v != 0) fail("ASQ after FLR");
    if (m_state != StOff) fail("state after FLR");
  endtask

  // Reset in the middle of traffic, then accesses in the first cycle after
  task automatic test_reset_mid_traffic();
    logic [63:0] v;
    logic [31:0] f;
    $display("[%0d] reset under traffic", cycle);
    enable_ctrl(15, 15, 1);
    for (int q = 1; q < 10; q++) create_pair(q, 30, 30);
    fork
      begin
        tick(150 + $urandom_range(150));
        rst_n = 0;
      end
    join_none

    // Keep host and firmware busy until the reset hits
    while (rst_n) begin
      random_doorbells(1 + $urandom_range(3), 10);
      if (!rst_n) break;
      drain_events(2);
      if (!rst_n) break;
      bar_rd(16'h2000 + 16'(8 * $urandom_range(20)), $urandom_range(3), 3, 1);
      fw_wr(16'h3000 + 16'(4 * $urandom_range(100)), $urandom);
    end
    $display("[%0d] reset asserted", cycle);
    tick(2);
    aw_pend.delete();
    w_pend.delete();
    ar_pend.delete();
    outstanding = 0;

    // APB setup in the last reset cycle, so its access is the first cycle after
    apb_addr = FwId;
    apb_write = 0;
    apb_req = '0;
    apb_req.paddr = FwId;
    apb_req.psel = 1;
    tick();
    rst_n = 1;
    apb_req.penable = 1;
    bar_rd(16'h0000, 0, 3, 1);
    bar_wr32(16'h0024, 32'h0003_0003);
    bar_rd(16'h0020, 0, 3, 1);
    do tick(); while (!apb_rsp.pready);
    if (apb_rsp.prdata != 32'h4b48_0100 || apb_rsp.pslverr) fail("APB access right after reset");
    tick();
    apb_req = '0;
    bar_wait();
    bar_peek(16'h0020, v);
    if (v[63:32] != 32'h0003_0003) fail("AQA write right after reset");
    fw_rd(FwCtrlStatus, f);
    if (f != 0) fail("controller state after reset");
  endtask

  // A clear while a window answer or an MSI-X read is pending
  // The window transfer ends with an error, and the MSI-X read waits for its
  // answer from the kept table.
  task automatic test_clear_aborts();
    logic [31:0] f;
    int n0;
    int m0;
    int k0;
    $display("[%0d] clear with pending window and MSI-X answers", cycle);
    n0 = n_win_abort;
    m0 = n_msix_abort;
    k0 = n_msix_kept;
    slow_units = 1;
    drain_auto = 0;
    bar_wr32(16'h0014, m_cc & ~32'h1);
    bar_wait();
    wait_state(StDrain);
    fork
      fw_rd(16'h3010, f);
      begin
        bar_rd(16'h2000, 1, 3, 1);
        tick(8);
        drain_auto = 1;
      end
    join
    bar_wait();
    wait_state(StOff, 500);

    // kh_pm is not cleared, so its late answer still ends the transfer
    enable_ctrl(15, 15, 1);
    drain_auto = 0;
    bar_wr32(16'h0014, m_cc & ~32'h1);
    bar_wait();
    wait_state(StDrain);
    fork
      fw_rd(16'h7010, f);
      begin
        tick(8);
        drain_auto = 1;
      end
    join
    wait_state(StOff, 500);
    slow_units = 0;
    fw_rd(16'h5020, f);
    bar_rd(16'h2010, 1, 3, 1);
    bar_wait();
    if (n_win_abort == n0) fail("window abort not reached");
    if (n_msix_kept == k0) fail("MSI-X read across a controller reset clear not reached");
    if (n_msix_abort != m0) fail("MSI-X read cut by a controller reset clear");
  endtask

  // FLR clear while an MSI-X table read waits for its answer
  task automatic test_flr_msix_read();
    int m0;
    $display("[%0d] FLR clear with a pending MSI-X read", cycle);
    m0 = n_msix_abort;
    slow_units = 1;
    fork
      bar_rd(16'h2010, 1, 3, 1);
      begin
        tick(8);
        flr_pulse = 1;
        tick(2);
      end
    join
    bar_wait();
    slow_units = 0;
    if (n_msix_abort == m0) fail("MSI-X read at an FLR clear not reached");
  endtask

  // Doorbells accepted just ahead of the clear of a controller reset
  // A doorbell accepted two cycles before the clear acts before it, on a live
  // queue, and the clear then leaves no event. One accepted in the cycle
  // before the clear acts after it, finds its queue deleted and leaves one
  // invalid doorbell register event for firmware.
  // Ring the admin SQ as soon as the enable sequence has created it, from the
  // random register file contents of power-up. The doorbell must be accepted
  // against head 0 and size 15, and the firmware view must show exactly it.
  task automatic test_first_doorbell();
    logic [31:0] v;
    int n;
    $display("[%0d] first doorbell after enable, from random register file contents", cycle);
    bp_pct = 0;
    gap_pct = 0;
    unit_traffic = 0;
    for (int q = 0; q < NumQ; q += 16) begin
      fw_wr(FwPtrQid, q);
      fw_rd(FwPtrSq, v);
      if (v != 0) fail($sformatf("PTR_SQ of queue %0d is %h before any create", q, v));
      fw_rd(FwPtrCq, v);
      if (v != 0) fail($sformatf("PTR_CQ of queue %0d is %h before any create", q, v));
    end
    fw_wr(FwPtrQid, 0);
    bar_wr32(16'h0024, {4'h0, 12'd15, 4'h0, 12'd15});
    bar_wr64(16'h0028, 64'h0000_1234_5678_9000);
    bar_wr64(16'h0030, 64'h0000_0abc_def0_1000);
    bar_wr32(16'h0014, 32'h0046_0001);
    bar_wait();
    wait_state(StWaitAck);
    fw_wr(FwIrqStatus, 32'h1);
    fw_wr(FwCtrlAck, 32'h1);
    n = 0;
    while (!m_sq_en[0]) begin
      tick();
      if (++n > 1000) fail("admin SQ never created");
    end
    bar_wr32(16'h1000, 32'd1);
    do tick(); while (!w_fire);
    $display("[%0d] admin SQ doorbell taken %0d cycles after its create", cycle, n + 1);
    tick(3);
    if (!sq_nonempty[0]) fail("first admin SQ doorbell did not raise sq_nonempty");
    fw_rd(FwPtrSq, v);
    if (v != 32'h0000_0001) fail($sformatf("PTR_SQ %h after the first doorbell, expected 1", v));
    fw_rd(FwDbEvtCount, v);
    if (v != 0) fail("first admin SQ doorbell refused");
  endtask

  task automatic test_doorbell_before_clear();
    $display("[%0d] SQ tail doorbells accepted ahead of a controller reset clear", cycle);
    bp_pct = 0;
    gap_pct = 0;
    unit_traffic = 0;
    doorbell_at_clear(2, 0);
    doorbell_at_clear(1, 1);
  endtask

  task automatic doorbell_at_clear(input int lead, input int events);
    logic [31:0] v;
    enable_ctrl(15, 15, 1);
    create_pair(1, 20, 20);
    drain_events(EvtDepth + 1);
    drain_auto = 0;
    bar_wr32(16'h0014, m_cc & ~32'h1);
    bar_wait();
    wait_state(StDrain);
    fw_rd(FwDbEvtCount, v);
    if (v != 0) fail("doorbell events queued before the test doorbell");
    clr_after_w_flr = 0;
    clr_after_w = lead;
    bar_wr32(16'h1000 + 16'(8 * 1), 32'd3);
    bar_wait();
    wait_state(StOff, 1000);
    drain_auto = 1;
    $display("[%0d] W handshake at cycle %0d, clear at cycle %0d", cycle, w_hs_cycle,
             timed_clr_cycle);
    if (timed_clr_cycle != w_hs_cycle + lead)
      fail($sformatf("clear not %0d cycles after the W handshake", lead));
    tick(4);

    // Check that the doorbell left no pointer behind the clear
    fw_wr(FwPtrQid, 1);
    fw_rd(FwPtrSq, v);
    if (v != 0) fail($sformatf("PTR_SQ of queue 1 is %h after the clear", v));
    fw_rd(FwDbEvtCount, v);
    $display("[%0d] doorbell events after the clear: %0d, expected %0d", cycle, v, events);
    if (v != 32'(events))
      fail($sformatf("%0d doorbell events after the clear, expected %0d", v, events));
    if (events != 0) begin
      fw_rd(FwDbEvt, v);
      $display("[%0d] DB_EVT %h", cycle, v);
      if (v != 32'h8000_0101) fail($sformatf("DB_EVT %h, expected 80000101", v));
      drain_events(EvtDepth + 1);
    end
  endtask

  // A CC write and an MSI-X table write accepted in the cycle before an FLR clear
  // Both are accepted ahead of the clear, which returns every BAR0 register to
  // its reset value and empties the MSI-X table. CC must read 0 after the FLR,
  // and the table write must not reach kh_irq after the clear.
  task automatic test_write_before_flr();
    logic [63:0] v;
    int faults;
    $display("[%0d] CC and MSI-X table writes accepted in the cycle before an FLR clear", cycle);
    bp_pct = 0;
    gap_pct = 0;
    unit_traffic = 0;
    faults = 0;

    // Write CC.IOSQES and CC.IOCQES alone, so the controller stays off
    clr_after_w_flr = 1;
    clr_after_w = 1;
    bar_wr32(16'h0014, 32'h0046_0000);
    bar_wait();
    tick(4);
    $display("[%0d] CC W handshake at cycle %0d, FLR clear at cycle %0d", cycle, w_hs_cycle,
             timed_clr_cycle);
    if (timed_clr_cycle != w_hs_cycle + 1) fail("FLR clear not in the cycle after the W handshake");
    bar_peek(16'h0010, v);
    $display("[%0d] CC after the FLR: %h", cycle, v[63:32]);
    if (v[63:32] != 0) begin
      $display("[%0d] MISMATCH CC reads %h after an FLR, written in the cycle before it", cycle,
               v[63:32]);
      faults++;
    end

    // Write the message data of vector 5
    msix_wr_take_cycle = -1;
    clr_after_w_flr = 1;
    clr_after_w = 1;
    bar_wr32(16'h2000 + 16'(16 * 5 + 8), 32'ha500_0005);
    bar_wait();
    tick(4);
    $display(
        "[%0d] table W handshake at cycle %0d, FLR clear at cycle %0d, kh_irq take at cycle %0d",
        cycle, w_hs_cycle, timed_clr_cycle, msix_wr_take_cycle);
    if (timed_clr_cycle != w_hs_cycle + 1) fail("FLR clear not in the cycle after the W handshake");
    if (msix_wr_take_cycle > timed_clr_cycle) begin
      $display(
          "[%0d] MISMATCH MSI-X table write accepted before the FLR clear reaches kh_irq after it",
          cycle);
      faults++;
    end
    if (faults != 0)
      fail($sformatf("%0d writes accepted before an FLR clear took effect after it", faults));
  endtask

  // Enable with random configurations, every check bit read by firmware
  task automatic test_enable_checks(input int rounds);
    logic [31:0] f;
    $display("[%0d] enable checks over %0d configurations", cycle, rounds);
    for (int r = 0; r < rounds; r++) begin
      logic [31:0] cc;
      int ams;
      ams = $urandom_range(7);
      if (ams > 3 && $urandom_range(1)) ams = $urandom_range(3);
      cc = 32'h0046_0001;
      cc[6:4] = ($urandom_range(2) == 0) ? 3'($urandom_range(7)) : 3'd0;
      cc[10:7] = ($urandom_range(2) == 0) ? 4'($urandom_range(15)) : 4'd0;
      cc[13:11] = 3'(ams);
      bar_wr32(16'h0024, {
               4'h0,
               12'($urandom_range(3) == 0 ? 0 : $urandom_range(4095)),
               4'h0,
               12'($urandom_range(3) == 0 ? 0 : $urandom_range(4095))
               });
      bar_wr32(16'h0014, cc);
      bar_wait();
      wait_state(StWaitAck);
      fw_rd(FwCtrlStatus, f);
      fw_wr(FwIrqStatus, 32'h1);
      fw_wr(FwCtrlAck, $urandom_range(3) == 0 ? 32'h2 : 32'h1);
      tick(8);
      bar_rd(16'h0018, 0, 3, 1);
      bar_wr32(16'h0014, cc & ~32'h1);
      bar_wait();
      wait_state(StOff, 1000);
    end
  endtask

  // Dense host traffic while clears land
  task automatic test_clear_under_traffic(input int rounds);
    int saved_bp;
    int saved_gap;
    $display("[%0d] clears under dense host traffic", cycle);
    saved_bp = bp_pct;
    saved_gap = gap_pct;
    bp_pct = 0;
    gap_pct = 0;
    for (int r = 0; r < rounds; r++) begin
      enable_ctrl(15, 15, 1);
      for (int q = 1; q < 6; q++) create_pair(q, 20, 20);
      drain_auto = 0;
      bar_wr32(16'h0014, m_cc & ~32'h1);
      bar_wait();
      wait_state(StDrain);
      for (int i = 0; i < 60; i++) begin
        if ($urandom_range(1)) bar_rd(16'(8 * $urandom_range(7)), 0, 3, 1);
        else bar_wr32(16'h1000 + 16'(8 * $urandom_range(6)), $urandom_range(5));
      end
      tick($urandom_range(10));
      if (r % 2) flr_pulse = 1;
      else drain_auto = 1;
      bar_wait();
      drain_auto = 1;
      wait_state(StOff, 1000);
      drain_events(EvtDepth + 1);
    end
    bp_pct  = saved_bp;
    gap_pct = saved_gap;
  endtask

  bit sq_cfg_hold;
  always @(negedge clk) begin
    #4;
    if (sq_cfg_hold) begin
      sq_cfg_ready <= 0;
      cq_cfg_ready <= 0;
    end
  end

  initial begin
    logic [31:0] seed;
    string case_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 32'd11;
    void'($urandom(seed));
    $display("tb_kh_regs: seed %0d", seed);
    cycle = 0;
    errors = 0;
    next_id = 0;
    outstanding = 0;
    bp_pct = 30;
    gap_pct = 30;
    unit_traffic = 1;
    drain_auto = 1;
    slow_units = 0;
    sq_cfg_hold = 0;
    apb_req = '0;
    win_irq = '0;
    for (int i = 0; i < 2 * Vectors; i++) msix_table[i] = {$urandom, $urandom};
    for (int i = 0; i < PbaWords; i++) msix_pba[i] = {$urandom, $urandom};
    for (int w = 0; w < 8; w++) for (int i = 0; i < 1024; i++) win_mem[w][i] = $urandom;
    do_reset(5);

    // Run one directed case alone when one is named
    if ($value$plusargs("case=%s", case_name)) begin
      $display("tb_kh_regs: case %s", case_name);
      case (case_name)
        "doorbell_before_clear": test_doorbell_before_clear();
        "write_before_flr": test_write_before_flr();
        "first_doorbell": test_first_doorbell();
        default: fail($sformatf("unknown case %s", case_name));
      endcase
      tick(20);
      if (errors == 0) $display("TEST PASSED");
      $finish;
    end

    test_reset_values();
    test_bursts();
    test_msix();
    test_enable_refuse();
    test_enable_checks(40);
    test_enable_accept();
    test_doorbells_all_queues();
    test_doorbell_latency();
    test_event_overflow();
    test_qop_errors();
    test_random_traffic(300);
    bp_pct  = 70;
    gap_pct = 60;
    test_random_traffic(200);
    bp_pct  = 0;
    gap_pct = 0;
    test_random_traffic(200);
    bp_pct  = 30;
    gap_pct = 30;
    test_shutdown();
    test_disable();
    test_enable_accept();
    test_clear_aborts();
    test_clear_under_traffic(10);
    test_enable_during_drain();
    test_flr_mid_traffic();
    test_flr_msix_read();
    test_reset_mid_traffic();
    test_enable_accept();
    test_random_traffic(100);
    test_doorbell_collision();
    test_disable();
    test_doorbell_before_clear();
    tick(20);

    $display(
        "tb_kh_regs: %0d cycles, doorbells ok %0d, bad register %0d, bad value %0d, events dropped %0d",
        cycle, n_db_ok, n_db_bad_reg, n_db_bad_val, n_evt_drop);
    $display(
        "tb_kh_regs: W beats %0d, R beats %0d, MSI-X requests %0d, configs %0d, window accesses %0d (%0d aborted)",
        n_wbeats, n_rbeats, n_msix, n_cfg, n_win, n_win_abort);
    $display("tb_kh_regs: %0d W beats taken at the port during a clear", n_wait_beats);
    $display(
        "tb_kh_regs: %0d W beats applied after a clear that followed their handshake, %0d discarded by an FLR clear",
        n_w_after_clr, n_w_dropped);
    $display(
        "tb_kh_regs: %0d W beats of the MSI-X window or at a clear taken later than the next cycle",
        n_late_beats);
    $display(
        "tb_kh_regs: clears %0d (FLR %0d), head writes %0d, tail writes %0d, MSI-X reads aborted %0d, kept %0d",
        n_clr, n_flr, n_head_wr, n_tail_wr, n_msix_abort, n_msix_kept);
    if (n_db_ok == 0 || n_db_bad_reg == 0 || n_db_bad_val == 0 || n_evt_drop == 0 || n_msix == 0 ||
        n_win == 0 || n_clr < 3 || n_flr == 0 || n_head_wr == 0 || n_tail_wr == 0 ||
        n_w_after_clr == 0 || n_w_dropped == 0) begin
      fail("a case was never reached");
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule

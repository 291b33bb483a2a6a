// Queue pointer file and doorbells

module kh_regs_ptr
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type qcfg_t = kh_pkg::kh_qcfg_t,
    parameter type ptr_wr_t = kh_pkg::kh_ptr_wr_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Doorbell beat, one per W handshake in the doorbell range
    input  logic             db_valid_i,
    input  logic [ QidW-1:0] db_qid_i,
    input  logic [     63:0] db_wdata_i,
    input  logic [      7:0] db_wstrb_i,
    output logic             sq_db_o,
    output logic             cq_db_o,
    output logic             evt_valid_o,
    output logic [ QidW-1:0] evt_qid_o,
    output logic [      1:0] evt_sq_kind_o,
    output logic [      1:0] evt_cq_kind_o,
    output logic [QptrW-1:0] evt_sq_value_o,
    output logic [QptrW-1:0] evt_cq_value_o,

    // Queue create and delete, applied when the unit takes the config
    input logic  sq_cfg_apply_i,
    input qcfg_t sq_cfg_i,
    input logic  cq_cfg_apply_i,
    input qcfg_t cq_cfg_i,

    // SQ ports toward kh_sqarb
    output logic    [Cfg.num_queues-1:0] sq_nonempty_o,
    input  logic    [          QidW-1:0] sq_rd_qid_i,
    output logic    [         QptrW-1:0] sq_rd_tail_o,
    output logic    [         QptrW-1:0] sq_rd_head_o,
    input  ptr_wr_t                      sq_head_wr_i,

    // CQ ports toward kh_sqarb and kh_cpl
    output logic    [Cfg.num_queues-1:0] cq_room_o,
    input  logic    [          QidW-1:0] cq_free_qid_i,
    output logic    [         QptrW-1:0] cq_free_o,
    input  logic    [          QidW-1:0] cq_rd_qid_i,
    output logic    [         QptrW-1:0] cq_rd_head_o,
    output logic    [         QptrW-1:0] cq_rd_tail_o,
    input  ptr_wr_t                      cq_tail_wr_i,
    input  logic    [          QidW-1:0] sqhd_qid_i,
    output logic    [         QptrW-1:0] sqhd_o,

    // Firmware readback
    input  logic [ QidW-1:0] fw_qid_i,
    output logic [QptrW-1:0] fw_sq_tail_o,
    output logic [QptrW-1:0] fw_sq_head_o,
    output logic [QptrW-1:0] fw_cq_head_o,
    output logic [QptrW-1:0] fw_cq_tail_o,
    output logic [QptrW-1:0] fw_sq_size_o,
    output logic [QptrW-1:0] fw_cq_size_o,
    output logic             fw_sq_en_o,
    output logic             fw_cq_en_o
);

  localparam int unsigned NumQ = Cfg.num_queues;

  // A doorbell holds 16 pointer bits, a config only its size here
  logic unused_bits;
  assign unused_bits = ^{db_wdata_i[63:48], db_wdata_i[31:16], sq_cfg_i, cq_cfg_i};

  // Doorbell event kinds
  localparam logic [1:0] EvtNone = 2'd0;
  localparam logic [1:0] EvtBadReg = 2'd1;
  localparam logic [1:0] EvtBadValue = 2'd2;

  // Read copies of each field
  localparam int unsigned SqTailDb = 0;
  localparam int unsigned SqTailArb = 1;
  localparam int unsigned SqTailFw = 2;
  localparam int unsigned SqTailCopies = 3;

  localparam int unsigned SqHeadDb = 0;
  localparam int unsigned SqHeadArb = 1;
  localparam int unsigned SqHeadCpl = 2;
  localparam int unsigned SqHeadFw = 3;
  localparam int unsigned SqHeadCopies = 4;

  localparam int unsigned SqSizeDb = 0;
  localparam int unsigned SqSizeFw = 1;
  localparam int unsigned SqSizeCopies = 2;

  localparam int unsigned CqHeadDb = 0;
  localparam int unsigned CqHeadTail = 1;
  localparam int unsigned CqHeadCpl = 2;
  localparam int unsigned CqHeadArb = 3;
  localparam int unsigned CqHeadFw = 4;
  localparam int unsigned CqHeadCopies = 5;

  localparam int unsigned CqTailDb = 0;
  localparam int unsigned CqTailCpl = 1;
  localparam int unsigned CqTailArb = 2;
  localparam int unsigned CqTailFw = 3;
  localparam int unsigned CqTailCopies = 4;

  localparam int unsigned CqSizeDb = 0;
  localparam int unsigned CqSizeTail = 1;
  localparam int unsigned CqSizeArb = 2;
  localparam int unsigned CqSizeFw = 3;
  localparam int unsigned CqSizeCopies = 4;

  typedef logic [QptrW-1:0] ptr_t;
  typedef logic [QidW-1:0] qid_t;

  // One lane write, also its forward register
  typedef struct packed {
    logic valid;
    qid_t qid;
    ptr_t ptr;
  } lane_wr_t;

  logic [NumQ-1:0] sq_en_q;
  logic [NumQ-1:0] cq_en_q;
  logic [NumQ-1:0] sq_nonempty_q;
  logic [NumQ-1:0] cq_room_q;

  // Field ports
  logic [SqTailCopies-1:0] sq_tail_re;
  logic [SqHeadCopies-1:0] sq_head_re;
  logic [SqSizeCopies-1:0] sq_size_re;
  logic [CqHeadCopies-1:0] cq_head_re;
  logic [CqTailCopies-1:0] cq_tail_re;
  logic [CqSizeCopies-1:0] cq_size_re;
  logic [SqTailCopies-1:0][QidW-1:0] sq_tail_raddr;
  ptr_t [SqTailCopies-1:0] sq_tail_rdata;
  logic [SqHeadCopies-1:0][QidW-1:0] sq_head_raddr;
  ptr_t [SqHeadCopies-1:0] sq_head_rdata;
  logic [SqSizeCopies-1:0][QidW-1:0] sq_size_raddr;
  ptr_t [SqSizeCopies-1:0] sq_size_rdata;
  logic [CqHeadCopies-1:0][QidW-1:0] cq_head_raddr;
  ptr_t [CqHeadCopies-1:0] cq_head_rdata;
  logic [CqTailCopies-1:0][QidW-1:0] cq_tail_raddr;
  ptr_t [CqTailCopies-1:0] cq_tail_rdata;
  logic [CqSizeCopies-1:0][QidW-1:0] cq_size_raddr;
  ptr_t [CqSizeCopies-1:0] cq_size_rdata;

  // Queue configs
  logic sq_create;
  logic cq_any;
  logic sq_cfg_s0_hit;
  logic cq_cfg_s0_hit;
  logic head_cfg_s0_hit;
  logic tail_cfg_s0_hit;

  // Stage 0 of the doorbell lanes
  logic db_in_range;
  logic sq_touch;
  logic cq_touch;
  logic db_sq_en;
  logic db_cq_en;

  // Stage 1 of the doorbell lanes
  logic db1_valid_q;
  qid_t db1_qid_q;
  logic db1_sq_touch_q;
  logic db1_cq_touch_q;
  logic db1_sq_kill_q;
  logic db1_cq_kill_q;
  logic db1_sq_en_q;
  logic db1_cq_en_q;
  ptr_t db1_sq_new_q;
  ptr_t db1_cq_new_q;

  // Stage 1 of the unit lanes
  lane_wr_t hw1_q;
  logic hw1_en_q;
  logic hw1_kill_q;
  lane_wr_t tw1_q;
  logic tw1_en_q;
  logic tw1_kill_q;

  // Stage 1 results
  logic db1_sq_kill;
  logic db1_cq_kill;
  logic hw1_kill;
  logic tw1_kill;
  logic sq_ok;
  logic cq_ok;
  logic cq_window_ok;
  logic [1:0] sq_kind;
  logic [1:0] cq_kind;
  lane_wr_t sq_tail_wr;
  lane_wr_t sq_head_wr;
  lane_wr_t cq_head_wr;
  lane_wr_t cq_tail_wr;
  ptr_t db_head_seen;
  ptr_t hw_tail_seen;
  ptr_t db_cq_head_seen;
  ptr_t db_cq_tail_seen;
  ptr_t db_cq_tail_now;
  ptr_t tw_head_seen;
  logic sq_flag_db;
  logic sq_flag_hw;
  logic cq_flag_db;
  logic cq_flag_tw;

  // Forward registers, the writes of the previous cycle
  lane_wr_t sq_tail_fwd_q;
  lane_wr_t sq_head_fwd_q;
  lane_wr_t cq_head_fwd_q;
  lane_wr_t cq_tail_fwd_q;

  function automatic logic pick_bit(input logic [NumQ-1:0] bits, input logic [QidW-1:0] qid);
    return (32'(qid) < NumQ) ? bits[qid] : 1'b0;
  endfunction

  // Full when the slot after the reserved tail is the head
  function automatic logic cq_full(input ptr_t tail, input ptr_t head, input ptr_t size);
    return (tail == size) ? (head == '0) : (tail + 1'b1 == head);
  endfunction

  // Take the forwarded value of a queue, else the read
  function automatic ptr_t forward(input lane_wr_t now, input lane_wr_t last, input qid_t qid,
                                   input ptr_t read);
    if (now.valid && now.qid == qid) begin
      return now.ptr;
    end else if (last.valid && last.qid == qid) begin
      return last.ptr;
    end
    return read;
  endfunction

  // --------------------------------------------------------------------------
  // Queue configs
  // --------------------------------------------------------------------------

  // A config of a queue beats a lane write of it in the same cycle
  // Operations of that queue in stage 0 are killed. In stage 1 a create and a
  // CQ delete kill the write too, and an SQ delete lets it land, because a
  // deleted SQ keeps its pointers.
  assign sq_create = sq_cfg_apply_i && sq_cfg_i.create;
  assign cq_any = cq_cfg_apply_i;
  assign sq_cfg_s0_hit = sq_cfg_apply_i && (sq_cfg_i.qid == db_qid_i);
  assign cq_cfg_s0_hit = cq_cfg_apply_i && (cq_cfg_i.qid == db_qid_i);
  assign head_cfg_s0_hit = sq_cfg_apply_i && (sq_cfg_i.qid == sq_head_wr_i.qid);
  assign tail_cfg_s0_hit = cq_cfg_apply_i && (cq_cfg_i.qid == cq_tail_wr_i.qid);

  assign db1_sq_kill = db1_sq_kill_q || (sq_create && sq_cfg_i.qid == db1_qid_q);
  assign db1_cq_kill = db1_cq_kill_q || (cq_any && cq_cfg_i.qid == db1_qid_q);
  assign hw1_kill = hw1_kill_q || (sq_create && sq_cfg_i.qid == hw1_q.qid);
  assign tw1_kill = tw1_kill_q || (cq_any && cq_cfg_i.qid == tw1_q.qid);

  // --------------------------------------------------------------------------
  // Stage 0: read the addressed queue
  // --------------------------------------------------------------------------

  // Take the whole word when any of its strobes is set
  assign db_in_range = (32'(db_qid_i) < NumQ);
  assign sq_touch = db_valid_i && db_in_range && (|db_wstrb_i[3:0]);
  assign cq_touch = db_valid_i && db_in_range && (|db_wstrb_i[7:4]);
  assign db_sq_en = pick_bit(sq_en_q, db_qid_i);
  assign db_cq_en = pick_bit(cq_en_q, db_qid_i);

  // Wake kh_sqarb and kh_cpl at decode
  // The value is checked only in stage 1, so a wake can come for a doorbell
  // that is refused there. A clear does not hold a wake back, so that clr_i
  // reaches no output.
  assign sq_db_o = sq_touch && db_sq_en;
  assign cq_db_o = cq_touch && db_cq_en;

  assign sq_tail_raddr[SqTailDb] = sq_head_wr_i.qid;
  assign sq_head_raddr[SqHeadDb] = db_qid_i;
  assign sq_size_raddr[SqSizeDb] = db_qid_i;
  assign cq_head_raddr[CqHeadDb] = db_qid_i;
  assign cq_tail_raddr[CqTailDb] = db_qid_i;
  assign cq_size_raddr[CqSizeDb] = db_qid_i;
  assign cq_head_raddr[CqHeadTail] = cq_tail_wr_i.qid;
  assign cq_size_raddr[CqSizeTail] = cq_tail_wr_i.qid;

  // Move stage 0 to stage 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      db1_valid_q <= 1'b0;
      hw1_q       <= '0;
      tw1_q       <= '0;
    end else begin
      db1_valid_q <= (sq_touch || cq_touch) && !clr_i;
      hw1_q.valid <= sq_head_wr_i.valid && !clr_i;
      tw1_q.valid <= cq_tail_wr_i.valid && !clr_i;
      if (sq_head_wr_i.valid) begin
        hw1_q.qid <= sq_head_wr_i.qid;
        hw1_q.ptr <= sq_head_wr_i.ptr;
      end
      if (cq_tail_wr_i.valid) begin
        tw1_q.qid <= cq_tail_wr_i.qid;
        tw1_q.ptr <= cq_tail_wr_i.ptr;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (db_valid_i) begin
      db1_qid_q      <= db_qid_i;
      db1_sq_touch_q <= sq_touch;
      db1_cq_touch_q <= cq_touch;
      db1_sq_kill_q  <= sq_cfg_s0_hit;
      db1_cq_kill_q  <= cq_cfg_s0_hit;
      db1_sq_en_q    <= db_sq_en;
      db1_cq_en_q    <= db_cq_en;
      db1_sq_new_q   <= db_wdata_i[15:0];
      db1_cq_new_q   <= db_wdata_i[47:32];
    end
    if (sq_head_wr_i.valid) begin
      hw1_en_q   <= pick_bit(sq_en_q, sq_head_wr_i.qid);
      hw1_kill_q <= head_cfg_s0_hit;
    end
    if (cq_tail_wr_i.valid) begin
      tw1_en_q   <= pick_bit(cq_en_q, cq_tail_wr_i.qid);
      tw1_kill_q <= tail_cfg_s0_hit;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: check, merge and write
  // --------------------------------------------------------------------------

  // Take the unit writes, which are never refused
  // A head write of a deleted SQ still lands, so that completions of commands
  // fetched before the delete report the head that their entries left.
  assign sq_head_wr = '{
          valid: hw1_q.valid && !hw1_kill && !clr_i,
          qid: hw1_q.qid,
          ptr: hw1_q.ptr
      };
  assign cq_tail_wr = '{
          valid: tw1_q.valid && !tw1_kill && !clr_i,
          qid: tw1_q.qid,
          ptr: tw1_q.ptr
      };

  // Check the SQ tail directly at the register file output
  // This compare is the one path from a register file output into logic
  // without a register, so that the doorbell reaches kh_sqarb in time.
  assign sq_ok = db1_sq_en_q && (db1_sq_new_q <= sq_size_rdata[SqSizeDb]);

  // Find the pointers that the doorbell lanes work against
  assign db_head_seen = forward(sq_head_wr, sq_head_fwd_q, db1_qid_q, sq_head_rdata[SqHeadDb]);
  assign db_cq_head_seen = forward('0, cq_head_fwd_q, db1_qid_q, cq_head_rdata[CqHeadDb]);
  assign db_cq_tail_seen = forward('0, cq_tail_fwd_q, db1_qid_q, cq_tail_rdata[CqTailDb]);
  assign db_cq_tail_now = forward(cq_tail_wr, cq_tail_fwd_q, db1_qid_q, cq_tail_rdata[CqTailDb]);

  // Check the new CQ head against the posted window
  // The reserved tail may run ahead of the entries actually written, so a head
  // up to it is accepted. A tail written by kh_cpl in this cycle is not seen,
  // which only makes the check stricter.
  always_comb begin
    if (db_cq_head_seen <= db_cq_tail_seen) begin
      cq_window_ok = (db1_cq_new_q >= db_cq_head_seen) && (db1_cq_new_q <= db_cq_tail_seen);
    end else begin
      cq_window_ok = (db1_cq_new_q >= db_cq_head_seen) || (db1_cq_new_q <= db_cq_tail_seen);
    end
  end

  assign cq_ok = db1_cq_en_q && (db1_cq_new_q <= cq_size_rdata[CqSizeDb]) && cq_window_ok;

  assign sq_tail_wr = '{
          valid: db1_valid_q && db1_sq_touch_q && sq_ok && !db1_sq_kill && !clr_i,
          qid: db1_qid_q,
          ptr: db1_sq_new_q
      };
  assign cq_head_wr = '{
          valid: db1_valid_q && db1_cq_touch_q && cq_ok && !db1_cq_kill && !clr_i,
          qid: db1_qid_q,
          ptr: db1_cq_new_q
      };

  // Find the pointers that the unit lanes work against
  assign hw_tail_seen = forward(sq_tail_wr, sq_tail_fwd_q, hw1_q.qid, sq_tail_rdata[SqTailDb]);
  assign tw_head_seen = forward(cq_head_wr, cq_head_fwd_q, tw1_q.qid, cq_head_rdata[CqHeadTail]);

  // New flags, equal when both lanes of a side write one queue
  assign sq_flag_db = db1_sq_en_q && (db1_sq_new_q != db_head_seen);
  assign sq_flag_hw = hw1_en_q && (hw_tail_seen != hw1_q.ptr);
  assign cq_flag_db = db1_cq_en_q && !cq_full(
      db_cq_tail_now, db1_cq_new_q, cq_size_rdata[CqSizeDb]
  );
  assign cq_flag_tw = tw1_en_q && !cq_full(tw1_q.ptr, tw_head_seen, cq_size_rdata[CqSizeTail]);

  // Classify failures
  always_comb begin
    sq_kind = EvtNone;
    if (db1_sq_touch_q && !db1_sq_en_q) begin
      sq_kind = EvtBadReg;
    end else if (db1_sq_touch_q && !sq_ok) begin
      sq_kind = EvtBadValue;
    end
    cq_kind = EvtNone;
    if (db1_cq_touch_q && !db1_cq_en_q) begin
      cq_kind = EvtBadReg;
    end else if (db1_cq_touch_q && !cq_ok) begin
      cq_kind = EvtBadValue;
    end
  end

  // Register the event toward the firmware queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_o <= 1'b0;
    end else begin
      evt_valid_o <= !clr_i && db1_valid_q && ((sq_kind != EvtNone) || (cq_kind != EvtNone));
    end
  end

  always_ff @(posedge clk_i) begin
    if (db1_valid_q) begin
      evt_qid_o <= db1_qid_q;
      evt_sq_kind_o <= sq_kind;
      evt_cq_kind_o <= cq_kind;
      evt_sq_value_o <= db1_sq_new_q;
      evt_cq_value_o <= db1_cq_new_q;
    end
  end

  // Keep each write of this cycle for the reads of the next one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_tail_fwd_q <= '0;
      sq_head_fwd_q <= '0;
      cq_head_fwd_q <= '0;
      cq_tail_fwd_q <= '0;
    end else begin
      sq_tail_fwd_q <= sq_tail_wr;
      sq_head_fwd_q <= sq_head_wr;
      cq_head_fwd_q <= cq_head_wr;
      cq_tail_fwd_q <= cq_tail_wr;
    end
  end

  // --------------------------------------------------------------------------
  // Enables and flags
  // --------------------------------------------------------------------------

  // Apply the configs last, so that they beat the lane writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_en_q       <= '0;
      cq_en_q       <= '0;
      sq_nonempty_q <= '0;
      cq_room_q     <= '0;
    end else if (clr_i) begin
      sq_en_q       <= '0;
      cq_en_q       <= '0;
      sq_nonempty_q <= '0;
      cq_room_q     <= '0;
    end else begin
      if (sq_head_wr.valid) begin
        sq_nonempty_q[sq_head_wr.qid] <= sq_flag_hw;
      end
      if (sq_tail_wr.valid) begin
        sq_nonempty_q[sq_tail_wr.qid] <= sq_flag_db;
      end
      if (cq_tail_wr.valid) begin
        cq_room_q[cq_tail_wr.qid] <= cq_flag_tw;
      end
      if (cq_head_wr.valid) begin
        cq_room_q[cq_head_wr.qid] <= cq_flag_db;
      end
      if (sq_cfg_apply_i) begin
        sq_en_q[sq_cfg_i.qid]       <= sq_cfg_i.create;
        sq_nonempty_q[sq_cfg_i.qid] <= 1'b0;
      end
      if (cq_cfg_apply_i) begin
        cq_en_q[cq_cfg_i.qid]   <= cq_cfg_i.create;
        cq_room_q[cq_cfg_i.qid] <= cq_cfg_i.create && (cq_cfg_i.qsize != '0);
      end
    end
  end

  assign sq_nonempty_o = sq_nonempty_q;
  assign cq_room_o = cq_room_q;

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------

  // Read the lane copies only for an operation, the port copies every cycle
  // The consumers name a queue one cycle ahead and read it again while a
  // stage holds, so their copies are read in every cycle.
  always_comb begin
    sq_tail_re = '1;
    sq_head_re = '1;
    sq_size_re = '1;
    cq_head_re = '1;
    cq_tail_re = '1;
    cq_size_re = '1;
    sq_tail_re[SqTailDb] = sq_head_wr_i.valid;
    sq_head_re[SqHeadDb] = db_valid_i;
    sq_size_re[SqSizeDb] = db_valid_i;
    cq_head_re[CqHeadDb] = db_valid_i;
    cq_tail_re[CqTailDb] = db_valid_i;
    cq_size_re[CqSizeDb] = db_valid_i;
    cq_head_re[CqHeadTail] = cq_tail_wr_i.valid;
    cq_size_re[CqSizeTail] = cq_tail_wr_i.valid;
  end

  assign sq_tail_raddr[SqTailArb] = sq_rd_qid_i;
  assign sq_tail_raddr[SqTailFw]  = fw_qid_i;
  assign sq_head_raddr[SqHeadArb] = sq_rd_qid_i;
  assign sq_head_raddr[SqHeadCpl] = sqhd_qid_i;
  assign sq_head_raddr[SqHeadFw]  = fw_qid_i;
  assign sq_size_raddr[SqSizeFw]  = fw_qid_i;
  assign cq_head_raddr[CqHeadCpl] = cq_rd_qid_i;
  assign cq_head_raddr[CqHeadArb] = cq_free_qid_i;
  assign cq_head_raddr[CqHeadFw]  = fw_qid_i;
  assign cq_tail_raddr[CqTailCpl] = cq_rd_qid_i;
  assign cq_tail_raddr[CqTailArb] = cq_free_qid_i;
  assign cq_tail_raddr[CqTailFw]  = fw_qid_i;
  assign cq_size_raddr[CqSizeArb] = cq_free_qid_i;
  assign cq_size_raddr[CqSizeFw]  = fw_qid_i;

  // A create leaves its pointers unwritten, so that they read as zero
  kh_regs_field #(
      .NumQ    (NumQ),
      .Copies  (SqTailCopies),
      .Width   (QptrW),
      .QidWidth(QidW)
  ) u_sq_tail (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (clr_i),
      .we_i      (sq_tail_wr.valid),
      .waddr_i   (sq_tail_wr.qid),
      .wdata_i   (sq_tail_wr.ptr),
      .zero_i    (sq_create),
      .zero_qid_i(sq_cfg_i.qid),
      .re_i      (sq_tail_re),
      .raddr_i   (sq_tail_raddr),
      .rdata_o   (sq_tail_rdata)
  );

  kh_regs_field #(
      .NumQ    (NumQ),
      .Copies  (SqHeadCopies),
      .Width   (QptrW),
      .QidWidth(QidW)
  ) u_sq_head (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (clr_i),
      .we_i      (sq_head_wr.valid),
      .waddr_i   (sq_head_wr.qid),
      .wdata_i   (sq_head_wr.ptr),
      .zero_i    (sq_create),
      .zero_qid_i(sq_cfg_i.qid),
      .re_i      (sq_head_re),
      .raddr_i   (sq_head_raddr),
      .rdata_o   (sq_head_rdata)
  );

  kh_regs_field #(
      .NumQ    (NumQ),
      .Copies  (SqSizeCopies),
      .Width   (QptrW),
      .QidWidth(QidW)
  ) u_sq_size (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (clr_i),
      .we_i      (sq_create),
      .waddr_i   (sq_cfg_i.qid),
      .wdata_i   (sq_cfg_i.qsize),
      .zero_i    (1'b0),
      .zero_qid_i(sq_cfg_i.qid),
      .re_i      (sq_size_re),
      .raddr_i   (sq_size_raddr),
      .rdata_o   (sq_size_rdata)
  );

  kh_regs_field #(
      .NumQ    (NumQ),
      .Copies  (CqHeadCopies),
      .Width   (QptrW),
      .QidWidth(QidW)
  ) u_cq_head (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (clr_i),
      .we_i      (cq_head_wr.valid),
      .waddr_i   (cq_head_wr.qid),
      .wdata_i   (cq_head_wr.ptr),
      .zero_i    (cq_any),
      .zero_qid_i(cq_cfg_i.qid),
      .re_i      (cq_head_re),
      .raddr_i   (cq_head_raddr),
      .rdata_o   (cq_head_rdata)
  );

  kh_regs_field #(
      .NumQ    (NumQ),
      .Copies  (CqTailCopies),
      .Width   (QptrW),
      .QidWidth(QidW)
  ) u_cq_tail (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (clr_i),
      .we_i      (cq_tail_wr.valid),
      .waddr_i   (cq_tail_wr.qid),
      .wdata_i   (cq_tail_wr.ptr),
      .zero_i    (cq_any),
      .zero_qid_i(cq_cfg_i.qid),
      .re_i      (cq_tail_re),
      .raddr_i   (cq_tail_raddr),
      .rdata_o   (cq_tail_rdata)
  );

  kh_regs_field #(
      .NumQ    (NumQ),
      .Copies  (CqSizeCopies),
      .Width   (QptrW),
      .QidWidth(QidW)
  ) u_cq_size (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (clr_i),
      .we_i      (cq_any),
      .waddr_i   (cq_cfg_i.qid),
      .wdata_i   (cq_cfg_i.qsize),
      .zero_i    (1'b0),
      .zero_qid_i(cq_cfg_i.qid),
      .re_i      (cq_size_re),
      .raddr_i   (cq_size_raddr),
      .rdata_o   (cq_size_rdata)
  );

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------

  ptr_t free_head;
  ptr_t free_tail;
  ptr_t free_size;
  ptr_t free_direct;
  ptr_t free_wrapped;
  ptr_t cq_free_q;

  assign sq_rd_tail_o = sq_tail_rdata[SqTailArb];
  assign sq_rd_head_o = sq_head_rdata[SqHeadArb];
  assign cq_rd_head_o = cq_head_rdata[CqHeadCpl];
  assign cq_rd_tail_o = cq_tail_rdata[CqTailCpl];
  assign sqhd_o = sq_head_rdata[SqHeadCpl];

  // Count free CQ entries
  // head - tail - 1 is head + ~tail. When the head does not lead the tail the
  // ring size is added back, head + ~tail + 1 + qsize, as one three-input sum.
  // The sums work on the register file outputs without a register in front,
  // and the count is registered, so cq_free_o comes two cycles after the
  // queue is named.
  assign free_head = cq_head_rdata[CqHeadArb];
  assign free_tail = cq_tail_rdata[CqTailArb];
  assign free_size = cq_size_rdata[CqSizeArb];
  assign free_direct = free_head + ~free_tail;
  assign free_wrapped = free_head - free_tail + free_size;

  always_ff @(posedge clk_i) begin
    cq_free_q <= (free_head > free_tail) ? free_direct : free_wrapped;
  end

  assign cq_free_o = cq_free_q;

  // Firmware view, one cycle behind PTR_QID
  logic fw_sq_en_q;
  logic fw_cq_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_sq_en_q <= 1'b0;
      fw_cq_en_q <= 1'b0;
    end else begin
      fw_sq_en_q <= pick_bit(sq_en_q, fw_qid_i);
      fw_cq_en_q <= pick_bit(cq_en_q, fw_qid_i);
    end
  end

  assign fw_sq_tail_o = sq_tail_rdata[SqTailFw];
  assign fw_sq_head_o = sq_head_rdata[SqHeadFw];
  assign fw_cq_head_o = cq_head_rdata[CqHeadFw];
  assign fw_cq_tail_o = cq_tail_rdata[CqTailFw];
  assign fw_sq_size_o = sq_size_rdata[SqSizeFw];
  assign fw_cq_size_o = cq_size_rdata[CqSizeFw];
  assign fw_sq_en_o   = fw_sq_en_q;
  assign fw_cq_en_o   = fw_cq_en_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Shadow of the pointer file, written when each lane writes
  ptr_t sh_sq_tail[NumQ];
  ptr_t sh_sq_head[NumQ];
  ptr_t sh_sq_size[NumQ];
  ptr_t sh_cq_head[NumQ];
  ptr_t sh_cq_tail[NumQ];
  ptr_t sh_cq_size[NumQ];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NumQ; q++) begin
        sh_sq_tail[q] <= '0;
        sh_sq_head[q] <= '0;
        sh_sq_size[q] <= '0;
        sh_cq_head[q] <= '0;
        sh_cq_tail[q] <= '0;
        sh_cq_size[q] <= '0;
      end
    end else if (clr_i) begin
      for (int q = 0; q < NumQ; q++) begin
        sh_sq_tail[q] <= '0;
        sh_sq_head[q] <= '0;
        sh_sq_size[q] <= '0;
        sh_cq_head[q] <= '0;
        sh_cq_tail[q] <= '0;
        sh_cq_size[q] <= '0;
      end
    end else begin
      if (sq_tail_wr.valid) sh_sq_tail[sq_tail_wr.qid] <= sq_tail_wr.ptr;
      if (sq_head_wr.valid) sh_sq_head[sq_head_wr.qid] <= sq_head_wr.ptr;
      if (cq_head_wr.valid) sh_cq_head[cq_head_wr.qid] <= cq_head_wr.ptr;
      if (cq_tail_wr.valid) sh_cq_tail[cq_tail_wr.qid] <= cq_tail_wr.ptr;
      if (sq_create) begin
        sh_sq_tail[sq_cfg_i.qid] <= '0;
        sh_sq_head[sq_cfg_i.qid] <= '0;
        sh_sq_size[sq_cfg_i.qid] <= sq_cfg_i.qsize;
      end
      if (cq_any) begin
        sh_cq_head[cq_cfg_i.qid] <= '0;
        sh_cq_tail[cq_cfg_i.qid] <= '0;
        sh_cq_size[cq_cfg_i.qid] <= cq_cfg_i.qsize;
      end
    end
  end

  // Every flag equals the compare of its queue's pointers
  for (genvar q = 0; q < NumQ; q++) begin : g_flag_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_nonempty_q[q] == (sq_en_q[q] && sh_sq_tail[q] != sh_sq_head[q]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) cq_room_q[q] == (cq_en_q[q] && !cq_full(
        sh_cq_tail[q], sh_cq_head[q], sh_cq_size[q]
    )));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_en_q[q] |-> sh_sq_tail[q] <= sh_sq_size[q]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cq_en_q[q] |-> sh_cq_head[q] <= sh_cq_size[q]);
  end

  // Each lane works against the current pointers, forwarding included
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    db1_valid_q && db1_sq_touch_q && !db1_sq_kill && !clr_i |->
    db_head_seen == sh_sq_head[db1_qid_q] || (sq_head_wr.valid && sq_head_wr.qid == db1_qid_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    db1_valid_q && db1_sq_touch_q && db1_sq_en_q && !db1_sq_kill && !clr_i |->
    sq_size_rdata[SqSizeDb] == sh_sq_size[db1_qid_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_head_wr.valid |-> hw_tail_seen == sh_sq_tail[hw1_q.qid] ||
    (sq_tail_wr.valid && sq_tail_wr.qid == hw1_q.qid));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    db1_valid_q && db1_cq_touch_q && !db1_cq_kill && !clr_i |->
    db_cq_head_seen == sh_cq_head[db1_qid_q] && db_cq_tail_seen == sh_cq_tail[db1_qid_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cq_tail_wr.valid |-> tw_head_seen == sh_cq_head[tw1_q.qid] ||
    (cq_head_wr.valid && cq_head_wr.qid == tw1_q.qid));

  // Two lanes of one side on one queue agree on its flag
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_tail_wr.valid && sq_head_wr.valid && sq_tail_wr.qid == sq_head_wr.qid |->
    sq_flag_db == sq_flag_hw);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cq_head_wr.valid && cq_tail_wr.valid && cq_head_wr.qid == cq_tail_wr.qid |->
    cq_flag_db == cq_flag_tw);

  // No update taken before a clear lands after it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clr_i |=> !db1_valid_q && !hw1_q.valid && !tw1_q.valid && !sq_tail_fwd_q.valid &&
    !sq_head_fwd_q.valid && !cq_head_fwd_q.valid && !cq_tail_fwd_q.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clr_i |=> sq_nonempty_q == '0 && cq_room_q == '0);

  // Writers name a real queue
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_head_wr_i.valid |-> 32'(sq_head_wr_i.qid) < NumQ);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cq_tail_wr_i.valid |-> 32'(cq_tail_wr_i.qid) < NumQ);

  // Pointers written by the units stay inside their ring
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_head_wr_i.valid && !clr_i |-> sq_head_wr_i.ptr <= sh_sq_size[sq_head_wr_i.qid]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cq_tail_wr_i.valid && !clr_i |-> cq_tail_wr_i.ptr <= sh_cq_size[cq_tail_wr_i.qid]);

  // A reserved tail never runs onto the head
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_tail_wr_i.valid && !clr_i |-> pick_bit(
      cq_room_q, cq_tail_wr_i.qid
  ));

  // A wake pulse only for a doorbell of an enabled queue
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_db_o |-> db_valid_i && db_sq_en);
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_db_o |-> db_valid_i && db_cq_en);
`endif

endmodule

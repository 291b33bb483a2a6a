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

  typedef logic [QptrW-1:0] ptr_t;

  ptr_t sq_tail_q[NumQ];
  ptr_t sq_head_q[NumQ];
  ptr_t sq_size_q[NumQ];
  ptr_t cq_head_q[NumQ];
  ptr_t cq_tail_q[NumQ];
  ptr_t cq_size_q[NumQ];
  logic [NumQ-1:0] sq_en_q;
  logic [NumQ-1:0] cq_en_q;
  logic [NumQ-1:0] sq_nonempty_q;
  logic [NumQ-1:0] cq_room_q;

  // Doorbell check signals
  logic db_in_range;
  logic sq_touch;
  logic cq_touch;
  logic db_sq_en;
  logic db_cq_en;
  ptr_t db_sq_size;
  ptr_t db_cq_size;
  ptr_t db_cq_head;
  ptr_t db_cq_tail;
  ptr_t sq_new;
  ptr_t cq_new;
  logic cq_window_ok;
  logic sq_ok;
  logic cq_ok;
  logic sq_write;
  logic cq_write;
  logic [1:0] sq_kind;
  logic [1:0] cq_kind;

  // Select a pointer of one queue
  function automatic ptr_t pick(input ptr_t table_i[NumQ], input logic [QidW-1:0] qid);
    return (32'(qid) < NumQ) ? table_i[qid] : '0;
  endfunction

  function automatic logic pick_bit(input logic [NumQ-1:0] bits, input logic [QidW-1:0] qid);
    return (32'(qid) < NumQ) ? bits[qid] : 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Doorbell check
  // --------------------------------------------------------------------------

  // Read the addressed queue
  // The qid comes from the registered beat address, so this path starts at a
  // flop and ends at the pointer flops in the W handshake cycle.
  assign db_in_range = (32'(db_qid_i) < NumQ);
  assign db_sq_en = pick_bit(sq_en_q, db_qid_i);
  assign db_cq_en = pick_bit(cq_en_q, db_qid_i);
  assign db_sq_size = pick(sq_size_q, db_qid_i);
  assign db_cq_size = pick(cq_size_q, db_qid_i);
  assign db_cq_head = pick(cq_head_q, db_qid_i);
  assign db_cq_tail = pick(cq_tail_q, db_qid_i);

  // Take the whole word when any of its strobes is set
  assign sq_touch = db_valid_i & db_in_range & (|db_wstrb_i[3:0]);
  assign cq_touch = db_valid_i & db_in_range & (|db_wstrb_i[7:4]);
  assign sq_new = db_wdata_i[15:0];
  assign cq_new = db_wdata_i[47:32];

  // Check the new head against the posted window
  // The reserved tail may run ahead of the entries actually written, so a head
  // up to it is accepted. A tail written by kh_cpl in this cycle is not seen,
  // which only makes the check stricter.
  always_comb begin
    if (db_cq_head <= db_cq_tail) begin
      cq_window_ok = (cq_new >= db_cq_head) && (cq_new <= db_cq_tail);
    end else begin
      cq_window_ok = (cq_new >= db_cq_head) || (cq_new <= db_cq_tail);
    end
  end

  assign sq_ok = db_sq_en & (sq_new <= db_sq_size);
  assign cq_ok = db_cq_en & (cq_new <= db_cq_size) & cq_window_ok;
  assign sq_write = sq_touch & sq_ok & ~clr_i;
  assign cq_write = cq_touch & cq_ok & ~clr_i;

  // Classify failures
  always_comb begin
    sq_kind = EvtNone;
    if (sq_touch && !db_sq_en) begin
      sq_kind = EvtBadReg;
    end else if (sq_touch && !sq_ok) begin
      sq_kind = EvtBadValue;
    end
    cq_kind = EvtNone;
    if (cq_touch && !db_cq_en) begin
      cq_kind = EvtBadReg;
    end else if (cq_touch && !cq_ok) begin
      cq_kind = EvtBadValue;
    end
  end

  // Wake pulses
  // A clear does not hold a wake back, so that clr_i reaches no output. A wake
  // in a clear only keeps a unit's clock on for a cycle.
  assign sq_db_o = sq_touch & sq_ok;
  assign cq_db_o = cq_touch & cq_ok;

  // Register the event toward the firmware queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_o <= 1'b0;
    end else begin
      evt_valid_o <= ~clr_i & ((sq_kind != EvtNone) | (cq_kind != EvtNone));
    end
  end

  always_ff @(posedge clk_i) begin
    if (db_valid_i) begin
      evt_qid_o <= db_qid_i;
      evt_sq_kind_o <= sq_kind;
      evt_cq_kind_o <= cq_kind;
      evt_sq_value_o <= sq_new;
      evt_cq_value_o <= cq_new;
    end
  end

  // --------------------------------------------------------------------------
  // Pointer file
  // --------------------------------------------------------------------------

  for (genvar q = 0; q < NumQ; q++) begin : g_queue
    logic db_sel;
    logic sq_cfg_sel;
    logic cq_cfg_sel;
    logic head_wr_sel;
    logic tail_wr_sel;
    logic sq_en_d;
    logic cq_en_d;
    ptr_t sq_tail_d;
    ptr_t sq_head_d;
    ptr_t sq_size_d;
    ptr_t cq_head_d;
    ptr_t cq_tail_d;
    ptr_t cq_size_d;
    logic cq_full_d;

    assign db_sel = (db_qid_i == QidW'(q));
    assign sq_cfg_sel = sq_cfg_apply_i & (sq_cfg_i.qid == QidW'(q));
    assign cq_cfg_sel = cq_cfg_apply_i & (cq_cfg_i.qid == QidW'(q));
    assign head_wr_sel = sq_head_wr_i.valid & (sq_head_wr_i.qid == QidW'(q));
    assign tail_wr_sel = cq_tail_wr_i.valid & (cq_tail_wr_i.qid == QidW'(q));

    // Next SQ state
    always_comb begin
      sq_en_d   = sq_en_q[q];
      sq_tail_d = sq_tail_q[q];
      sq_head_d = sq_head_q[q];
      sq_size_d = sq_size_q[q];
      if (clr_i) begin
        sq_en_d   = 1'b0;
        sq_tail_d = '0;
        sq_head_d = '0;
        sq_size_d = '0;
      end else if (sq_cfg_sel && sq_cfg_i.create) begin
        sq_en_d   = 1'b1;
        sq_tail_d = '0;
        sq_head_d = '0;
        sq_size_d = sq_cfg_i.qsize;
      end else if (sq_cfg_sel) begin
        // Keep the pointers of a deleted SQ, so that completions of its commands that are
        // still in flight report the head their entries left
        sq_en_d = 1'b0;
      end else begin
        if (sq_write && db_sel) begin
          sq_tail_d = sq_new;
        end
        if (head_wr_sel) begin
          sq_head_d = sq_head_wr_i.ptr;
        end
      end
    end

    // Next CQ state
    always_comb begin
      cq_en_d   = cq_en_q[q];
      cq_head_d = cq_head_q[q];
      cq_tail_d = cq_tail_q[q];
      cq_size_d = cq_size_q[q];
      if (clr_i) begin
        cq_en_d   = 1'b0;
        cq_head_d = '0;
        cq_tail_d = '0;
        cq_size_d = '0;
      end else if (cq_cfg_sel) begin
        cq_en_d   = cq_cfg_i.create;
        cq_head_d = '0;
        cq_tail_d = '0;
        cq_size_d = cq_cfg_i.qsize;
      end else begin
        if (cq_write && db_sel) begin
          cq_head_d = cq_new;
        end
        if (tail_wr_sel) begin
          cq_tail_d = cq_tail_wr_i.ptr;
        end
      end
    end

    // Full when the slot after the reserved tail is the head
    assign cq_full_d = (cq_tail_d == cq_size_d) ? (cq_head_d == '0) :
                                                  (cq_tail_d + 1'b1 == cq_head_d);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_en_q[q] <= 1'b0;
        sq_tail_q[q] <= '0;
        sq_head_q[q] <= '0;
        sq_size_q[q] <= '0;
        cq_en_q[q] <= 1'b0;
        cq_head_q[q] <= '0;
        cq_tail_q[q] <= '0;
        cq_size_q[q] <= '0;
        sq_nonempty_q[q] <= 1'b0;
        cq_room_q[q] <= 1'b0;
      end else begin
        sq_en_q[q] <= sq_en_d;
        sq_tail_q[q] <= sq_tail_d;
        sq_head_q[q] <= sq_head_d;
        sq_size_q[q] <= sq_size_d;
        cq_en_q[q] <= cq_en_d;
        cq_head_q[q] <= cq_head_d;
        cq_tail_q[q] <= cq_tail_d;
        cq_size_q[q] <= cq_size_d;
        sq_nonempty_q[q] <= sq_en_d & (sq_tail_d != sq_head_d);
        cq_room_q[q] <= cq_en_d & ~cq_full_d;
      end
    end
  end

  assign sq_nonempty_o = sq_nonempty_q;
  assign cq_room_o = cq_room_q;

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------

  ptr_t free_head;
  ptr_t free_tail;
  ptr_t free_size;
  ptr_t free_direct;
  ptr_t free_wrapped;
  ptr_t cq_free_q;
  ptr_t sq_rd_tail_q;
  ptr_t sq_rd_head_q;

  // Register the SQ pointers of the queue named a cycle ago
  always_ff @(posedge clk_i) begin
    sq_rd_tail_q <= pick(sq_tail_q, sq_rd_qid_i);
    sq_rd_head_q <= pick(sq_head_q, sq_rd_qid_i);
  end

  assign sq_rd_tail_o = sq_rd_tail_q;
  assign sq_rd_head_o = sq_rd_head_q;
  assign cq_rd_head_o = pick(cq_head_q, cq_rd_qid_i);
  assign cq_rd_tail_o = pick(cq_tail_q, cq_rd_qid_i);
  assign sqhd_o = pick(sq_head_q, sqhd_qid_i);

  // Count free CQ entries
  // head - tail - 1 is head + ~tail. When the head does not lead the tail the
  // ring size is added back, head + ~tail + 1 + qsize, as one three-input sum.
  // The count is registered, so it gives the pointers of the cycle in which
  // the queue was named, one cycle later.
  assign free_head = pick(cq_head_q, cq_free_qid_i);
  assign free_tail = pick(cq_tail_q, cq_free_qid_i);
  assign free_size = pick(cq_size_q, cq_free_qid_i);
  assign free_direct = free_head + ~free_tail;
  assign free_wrapped = free_head - free_tail + free_size;

  always_ff @(posedge clk_i) begin
    cq_free_q <= (free_head > free_tail) ? free_direct : free_wrapped;
  end

  assign cq_free_o = cq_free_q;

  // Firmware view
  assign fw_sq_tail_o = pick(sq_tail_q, fw_qid_i);
  assign fw_sq_head_o = pick(sq_head_q, fw_qid_i);
  assign fw_cq_head_o = pick(cq_head_q, fw_qid_i);
  assign fw_cq_tail_o = pick(cq_tail_q, fw_qid_i);
  assign fw_sq_size_o = pick(sq_size_q, fw_qid_i);
  assign fw_cq_size_o = pick(cq_size_q, fw_qid_i);
  assign fw_sq_en_o = pick_bit(sq_en_q, fw_qid_i);
  assign fw_cq_en_o = pick_bit(cq_en_q, fw_qid_i);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Writers name a real queue
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_head_wr_i.valid |-> 32'(sq_head_wr_i.qid) < NumQ);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cq_tail_wr_i.valid |-> 32'(cq_tail_wr_i.qid) < NumQ);

  // Pointers written by the units stay inside their ring
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_head_wr_i.valid && !clr_i |-> sq_head_wr_i.ptr <= pick(
      sq_size_q, sq_head_wr_i.qid
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cq_tail_wr_i.valid && !clr_i |-> cq_tail_wr_i.ptr <= pick(
      cq_size_q, cq_tail_wr_i.qid
  ));

  // A reserved tail never runs onto the head
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_tail_wr_i.valid && !clr_i |-> pick_bit(
      cq_room_q, cq_tail_wr_i.qid
  ));

  // Accepted doorbells keep the pointer inside the ring
  for (genvar q = 0; q < NumQ; q++) begin : g_ptr_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_en_q[q] |-> sq_tail_q[q] <= sq_size_q[q]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cq_en_q[q] |-> cq_head_q[q] <= cq_size_q[q]);
  end

  // A wake pulse only for a doorbell that passed its checks
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_db_o |-> db_valid_i && sq_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_db_o |-> db_valid_i && cq_ok);
`endif

endmodule

// MSI-X table and interrupt aggregation

module kh_irq
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type irq_evt_t = kh_pkg::kh_irq_evt_t,
    parameter type msix_req_t = kh_pkg::kh_msix_req_t,
    parameter type msix_rsp_t = kh_pkg::kh_msix_rsp_t,
    parameter type msix_msg_t = kh_pkg::kh_msix_msg_t,
    parameter type rb_req_t = kh_pkg::kh_rb_req_t,
    parameter type rb_rsp_t = kh_pkg::kh_rb_rsp_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clr_i,
    output logic       busy_o,
    output logic       timer_run_o,
    output logic       pending_open_o,
    input  kh_pm_ctl_t pm_ctl_i,

    // Interrupt events from kh_cpl
    input  irq_evt_t irq_evt_i,
    input  logic     irq_evt_valid_i,
    output logic     irq_evt_ready_o,

    // Time base
    input logic [StampW-1:0] tb_now_i,
    input logic              tb_tick_i,

    // MSI-X table and PBA from BAR0
    input  msix_req_t msix_req_i,
    output msix_rsp_t msix_rsp_o,
    input  logic      msix_enable_i,
    input  logic      msix_func_mask_i,

    // Message port
    output msix_msg_t msix_msg_o,
    output logic      msix_valid_o,
    input  logic      msix_ready_i,

    // Firmware window
    input  rb_req_t rb_req_i,
    output rb_rsp_t rb_rsp_o,
    output logic    irq_o
);

  localparam int unsigned NumV = Cfg.vectors;
  localparam int unsigned VecIdxW = $clog2(NumV);
  localparam int unsigned CountW = 9;
  localparam int unsigned TimeW = 15;
  localparam int unsigned CdWords = (NumV + 31) / 32;
  localparam int unsigned PbaWords = (NumV + 63) / 64;
  localparam int unsigned MsgDepth = 4;
  localparam int unsigned EvtDepth = 4;

  // Window offsets
  localparam logic [11:0] RegCoalesce = 12'h000;
  localparam logic [11:0] RegMsgCount = 12'h004;
  localparam logic [11:0] RegCdBase = 12'h010;
  localparam logic [11:0] RegStatus = 12'h040;
  localparam logic [11:0] RegEvent = 12'h044;
  localparam logic [11:0] RegEventPop = 12'h048;

  // Table entry in RAM; the mask bit is kept in flops
  typedef struct packed {
    logic [63:2] addr;
    logic [31:0] data;
  } entry_t;

  typedef enum logic [2:0] {
    TblIdle,
    TblRead,
    TblHold,
    TblWrite,
    TblAnswer
  } tbl_state_e;


  logic alive_q;
  logic flr_clr;

  // Settings, kept over every clear
  logic [7:0] thr_q;
  logic [TimeW-1:0] time_q;
  logic [NumV-1:0] cd_q;
  logic [31:0] msg_count_q;

  // Per-vector state
  logic [NumV-1:0] mask_q;
  logic [NumV-1:0] entry_valid_q;
  logic [NumV-1:0] pba_q;
  logic [NumV-1:0] want_q;
  logic [NumV-1:0] armed_q;
  logic [NumV-1:0][CountW-1:0] count_q;
  logic [NumV-1:0][StampW-1:0] deadline_q;
  logic [NumV-1:0] masked;
  logic [NumV-1:0] fire;
  logic [NumV-1:0] msg_req_q;

  // Time base
  logic [StampW-1:0] last_now_q;
  logic now_moved;

  // Event pipeline
  logic evt_take;
  logic e1_valid_q;
  irq_evt_t e1_q;
  logic e2_valid_q;
  logic [VecIdxW-1:0] e2_vector_q;
  logic [3:0] e2_count_q;
  logic [StampW-1:0] e2_deadline_q;
  logic [StampW-1:0] e2_past;
  logic e2_late;
  logic [StampW-1:0] e2_gap;
  logic e2_earlier;
  logic [StampW-1:0] e1_deadline;
  logic e1_in_range;
  logic e1_bad;

  // Message engine
  logic [NumV-1:0] msg_cand;
  logic [NumV-1:0] msg_gnt;
  logic [NumV-1:0] last_pick_q;
  logic [VecIdxW-1:0] msg_idx;
  logic msg_room;
  logic msg_pick;
  logic rd_valid_q;
  logic [VecIdxW-1:0] rd_vector_q;
  logic ld_valid_q;
  logic [VecIdxW-1:0] ld_vector_q;
  logic [NumV-1:0] msg_hold;
  logic [NumV-1:0] msg_eligible;
  logic ld_stale_q;
  logic msg_drop;
  logic msg_push;
  logic msg_in_ready;
  msix_msg_t msg_in;
  logic [$clog2(MsgDepth+1)-1:0] msg_count;
  logic msg_done;

  // Message port
  logic head_valid;
  msix_msg_t head;
  logic head_stale;
  logic [VecIdxW-1:0] head_vector;
  logic head_ready;
  logic head_open;
  logic head_drop;
  logic function_open;
  logic offer_held_q;

  // Table access
  tbl_state_e tbl_state_q;
  msix_req_t tbl_req_q;
  logic tbl_take;
  logic tbl_ready;
  logic tbl_rvalid_q;
  logic [7:0] tbl_entry;
  logic tbl_in_range;
  logic tbl_needs_ram;
  logic [7:0] take_entry;
  logic take_mask_write;
  logic take_data_write;
  logic tbl_data_pend;
  logic touch;
  logic [VecIdxW-1:0] touch_vector;
  logic [VecIdxW-1:0] tbl_vector;
  entry_t tbl_entry_q;
  entry_t tbl_merged;
  logic [63:0] tbl_rdata_q;
  logic [63:0] tbl_rdata;
  logic [PbaWords*64-1:0] pba_words;

  // RAM port
  logic ram_en;
  logic ram_we;
  logic [VecIdxW-1:0] ram_addr;
  entry_t ram_wdata;
  entry_t ram_rdata;
  logic tbl_ram_rd;
  logic tbl_ram_wr;

  // Window
  logic rb_take;
  logic rb_busy;
  logic [31:0] rb_rdata;
  logic rb_err;
  logic evt_valid;
  logic [VecW-1:0] evt_vector;
  logic [$clog2(EvtDepth+1)-1:0] evt_count;
  logic evt_overflow;
  logic [CdWords*32-1:0] cd_words;
  logic [11:0] cd_offset;
  logic [2:0] cd_index;

  // Track reset release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign flr_clr = clr_i && pm_ctl_i.flr;

  // Mask per vector, function mask and enable included
  assign masked  = mask_q | {NumV{msix_func_mask_i || !msix_enable_i}};

  // --------------------------------------------------------------------------
  // Time base
  // --------------------------------------------------------------------------

  // Follow tb_now_i instead of sampling tb_tick_i
  // The tick pulse wakes the unit, but its clock only starts the cycle after,
  // so the pulse itself can be missed. A change of tb_now_i is seen in the
  // cycles the wake keeps the clock on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_now_q <= '0;
    end else begin
      last_now_q <= tb_now_i;
    end
  end

  assign now_moved = tb_now_i != last_now_q;

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  assign irq_evt_ready_o = alive_q && !clr_i;
  assign evt_take = irq_evt_valid_i && irq_evt_ready_o;

  // E1: deadline of the event, modulo the stamp width
  // The deadline is one step before stamp + TIME. The stamp is the time base
  // rounded down at the AW, so a message sent at that step, and queued behind
  // at most every other vector, still leaves within TIME of the AW.
  assign e1_deadline = e1_q.stamp + StampW'(time_q) - 1'b1;

  // Report an event for a vector beyond the table to firmware
  assign e1_in_range = 32'(e1_q.vector) < NumV;
  assign e1_bad = e1_valid_q && !e1_in_range;

  // E2 compares with the time base of its own cycle, so a step in that cycle
  // is not missed by a vector that arms in it
  assign e2_past = tb_now_i - e2_deadline_q;
  assign e2_late = !e2_past[StampW-1];

  // Events of one vector can come from several CQs, whose write responses
  // are not in AW order, so a later event may carry an earlier stamp. The
  // timer keeps the earliest deadline.
  assign e2_gap = e2_deadline_q - deadline_q[e2_vector_q];
  assign e2_earlier = e2_gap[StampW-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
    end else if (clr_i) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= evt_take;
      e2_valid_q <= e1_valid_q && e1_in_range;
    end
  end

  always_ff @(posedge clk_i) begin
    if (evt_take) begin
      e1_q <= irq_evt_i;
    end
    if (e1_valid_q) begin
      e2_vector_q   <= VecIdxW'(e1_q.vector);
      e2_count_q    <= e1_q.count;
      e2_deadline_q <= e1_deadline;
    end
  end

  // E2: count, arm or fire, per vector
  // The admin vector, a vector with coalescing disabled and a threshold of
  // one entry fire on every event, and so does an event whose deadline has
  // passed. A timer that expires fires on the first time-base step at or
  // after its deadline.
  for (genvar v = 0; v < NumV; v++) begin : g_vec
    logic hit;
    logic no_aggr;
    logic [CountW-1:0] sum;
    logic full;
    logic [StampW-1:0] past;
    logic expired;

    assign hit = e2_valid_q && e2_vector_q == VecIdxW'(v);
    assign no_aggr = (v == 0) || cd_q[v] || (thr_q == '0);
    assign sum = count_q[v] + CountW'(e2_count_q);
    assign full = sum > CountW'(thr_q);
    assign past = tb_now_i - deadline_q[v];
    assign expired = armed_q[v] && now_moved && !past[StampW-1];
    assign fire[v] = expired || (hit && (no_aggr || full || e2_late));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        armed_q[v] <= 1'b0;
        count_q[v] <= '0;
      end else if (clr_i) begin
        armed_q[v] <= 1'b0;
        count_q[v] <= '0;
      end else if (fire[v]) begin
        armed_q[v] <= 1'b0;
        count_q[v] <= '0;
      end else if (hit) begin
        armed_q[v] <= 1'b1;
        count_q[v] <= sum;
      end
    end

    always_ff @(posedge clk_i) begin
      if (hit && (!armed_q[v] || e2_earlier)) begin
        deadline_q[v] <= e2_deadline_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pending and wanted messages
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q    <= '0;
      pba_q     <= '0;
      msg_req_q <= '0;
    end else if (clr_i) begin
      want_q    <= '0;
      pba_q     <= '0;
      msg_req_q <= '0;
    end else begin
      // A fired or wanted vector that is masked waits in the PBA
      want_q    <= (want_q | fire) & ~masked;
      pba_q     <= pba_q | ((want_q | fire) & masked);
      msg_req_q <= (want_q | pba_q) & ~masked;
      if (msg_drop) begin
        pba_q[ld_vector_q] <= 1'b1;
      end
      if (head_drop) begin
        pba_q[head_vector] <= 1'b1;
      end

      // A pick in the cycle of a drop of its own vector stands in for the
      // dropped message, because its entry is read later. Setting the pending
      // bit as well would send the message twice.
      if (msg_pick) begin
        want_q[msg_idx] <= 1'b0;
        pba_q[msg_idx]  <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Message engine
  // --------------------------------------------------------------------------

  // Pick one vector per cycle
  // msg_req_q still shows the vector picked in the previous cycle, because it
  // is registered from the wait and pending bits that the pick clears, so
  // that vector is left out for one cycle.
  assign msg_cand = msg_req_q & ~last_pick_q;
  assign msg_room = msg_count + ($clog2(
      MsgDepth + 1
  ))'(rd_valid_q) + ($clog2(
      MsgDepth + 1
  ))'(ld_valid_q) < ($clog2(
      MsgDepth + 1
  ))'(MsgDepth);

  // Hold back a vector while a write of its address or data is on its way to
  // the RAM, so that its entry is read only after the write
  assign msg_hold = tbl_data_pend ? (NumV'(1) << tbl_vector) : '0;
  assign msg_eligible = msg_cand & ~msg_hold;
  assign msg_pick = alive_q && !clr_i && msg_room && (|msg_eligible);

  kh_rr_arb #(
      .N(NumV)
  ) u_msg_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (msg_eligible),
      .gnt_o    (msg_gnt),
      .gnt_idx_o(msg_idx),
      .advance_i(msg_pick)
  );

  // Read the entry, then load it unless the vector was masked meanwhile
  // A read in a cycle in which a write of the same entry is taken or still
  // waits for the RAM returns the old entry, so its message is marked stale.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pick_q <= '0;
      rd_valid_q  <= 1'b0;
      ld_valid_q  <= 1'b0;
      ld_stale_q  <= 1'b0;
    end else if (clr_i) begin
      last_pick_q <= '0;
      rd_valid_q  <= 1'b0;
      ld_valid_q  <= 1'b0;
      ld_stale_q  <= 1'b0;
    end else begin
      last_pick_q <= msg_pick ? msg_gnt : '0;
      rd_valid_q  <= msg_pick;
      ld_valid_q  <= rd_valid_q;
      ld_stale_q  <= rd_valid_q && touch && (rd_vector_q == touch_vector);
    end
  end

  always_ff @(posedge clk_i) begin
    if (msg_pick) begin
      rd_vector_q <= msg_idx;
    end
    if (rd_valid_q) begin
      ld_vector_q <= rd_vector_q;
    end
  end

  assign msg_drop = ld_valid_q && masked[ld_vector_q];
  assign msg_push = ld_valid_q && !masked[ld_vector_q];

  always_comb begin
    msg_in        = '0;
    msg_in.addr   = entry_valid_q[ld_vector_q] ? {ram_rdata.addr, 2'b00} : '0;
    msg_in.data   = entry_valid_q[ld_vector_q] ? ram_rdata.data : '0;
    msg_in.vector = VecW'(ld_vector_q);
  end

  // Queue messages for the port
  kh_irq_msgq #(
      .msg_t  (msix_msg_t),
      .Depth  (MsgDepth),
      .VecIdxW(VecIdxW)
  ) u_msg_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (clr_i),
      .in_valid_i    (msg_push),
      .in_ready_o    (msg_in_ready),
      .in_msg_i      (msg_in),
      .in_stale_i    (ld_stale_q),
      .touch_i       (touch),
      .touch_vector_i(touch_vector),
      .out_valid_o   (head_valid),
      .out_ready_i   (head_ready),
      .out_msg_o     (head),
      .out_stale_o   (head_stale),
      .count_o       (msg_count)
  );

  // Offer the head only while its vector is open and its entry unchanged
  // The function mask and MSI-X enable act in the cycle they change, which
  // takes one gate from those inputs to msix_valid_o. An offer that has
  // started stays until it is taken, because the port does not allow a
  // withdrawn offer. A head that finds its vector masked, or its entry
  // rewritten since it was read, before its offer starts goes back to its
  // pending bit and is read again.
  assign head_vector = VecIdxW'(head.vector);
  assign head_open = head_valid && !mask_q[head_vector] && !head_stale;
  assign function_open = msix_enable_i && !msix_func_mask_i;
  assign msix_valid_o = (head_valid && offer_held_q) || (head_open && function_open);
  assign head_drop = head_valid && !offer_held_q && (masked[head_vector] || head_stale);
  assign head_ready = msix_ready_i || head_drop;
  assign msix_msg_o = head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_held_q <= 1'b0;
    end else if (clr_i) begin
      offer_held_q <= 1'b0;
    end else begin
      offer_held_q <= msix_valid_o && !msix_ready_i;
    end
  end

  assign msg_done = msix_valid_o && msix_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_count_q <= '0;
    end else if (msg_done) begin
      msg_count_q <= msg_count_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // MSI-X table and PBA
  // --------------------------------------------------------------------------

  // Decode the access
  // Qword 0 of an entry is the message address, qword 1 the message data in
  // its low dword and vector control in its high dword.
  assign tbl_entry = tbl_req_q.addr[11:4];
  assign tbl_in_range = 32'(tbl_entry) < NumV;
  assign tbl_vector = VecIdxW'(tbl_entry);
  assign tbl_needs_ram = !tbl_req_q.pba && tbl_in_range &&
      (!tbl_req_q.write || !tbl_req_q.addr[3] || (|tbl_req_q.wstrb[3:0]));

  assign tbl_ready = alive_q && !clr_i && (tbl_state_q == TblIdle);
  assign tbl_take = msix_req_i.valid && tbl_ready;

  // Decode a vector control write at its take
  // kh_regs queues the B of a table write in the cycle of the take, so the
  // mask bit is written then, and acts from the cycle before the B can
  // leave.
  assign take_entry = msix_req_i.addr[11:4];
  assign take_mask_write = tbl_take && msix_req_i.write && !msix_req_i.pba &&
      (32'(take_entry) < NumV) && msix_req_i.addr[3] && msix_req_i.wstrb[4];

  // Track a write of address or data bytes from its take to its RAM write
  // Messages of that vector read in this span carry the old entry. They are
  // marked from the take, so no offer with the old entry starts once the B
  // can leave.
  assign take_data_write = tbl_take && msix_req_i.write && !msix_req_i.pba &&
      (32'(take_entry) < NumV) && (!msix_req_i.addr[3] || (|msix_req_i.wstrb[3:0]));
  assign tbl_data_pend = tbl_req_q.write && tbl_needs_ram &&
      (tbl_state_q == TblRead || tbl_state_q == TblHold || tbl_state_q == TblWrite);
  assign touch = take_data_write || tbl_data_pend;
  assign touch_vector = tbl_data_pend ? tbl_vector : VecIdxW'(take_entry);

  // The message engine has the port first
  assign tbl_ram_rd = (tbl_state_q == TblRead) && tbl_needs_ram && !rd_valid_q;
  assign tbl_ram_wr = (tbl_state_q == TblWrite) && !rd_valid_q;

  // Finish a taken request across a controller reset clear
  // kh_regs has already queued the B of a write, and the clear keeps the
  // table, so only an FLR clear, which empties the table, drops the request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_state_q <= TblIdle;
    end else if (flr_clr) begin
      tbl_state_q <= TblIdle;
    end else begin
      unique case (tbl_state_q)
        TblIdle: begin
          if (tbl_take) begin
            tbl_state_q <= TblRead;
          end
        end
        TblRead: begin
          if (!tbl_needs_ram) begin
            tbl_state_q <= TblAnswer;
          end else if (tbl_ram_rd) begin
            tbl_state_q <= TblHold;
          end
        end
        TblHold:   tbl_state_q <= tbl_req_q.write ? TblWrite : TblAnswer;
        TblWrite: begin
          if (tbl_ram_wr) begin
            tbl_state_q <= TblAnswer;
          end
        end
        TblAnswer: tbl_state_q <= TblIdle;
        default:   tbl_state_q <= TblIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbl_take) begin
      tbl_req_q <= msix_req_i;
    end
    if (tbl_state_q == TblHold) begin
      tbl_entry_q <= entry_valid_q[tbl_vector] ? ram_rdata : '0;
    end
  end

  // Merge written bytes into the entry
  always_comb begin
    tbl_merged = tbl_entry_q;
    if (!tbl_req_q.addr[3]) begin
      for (int b = 0; b < 8; b++) begin
        if (tbl_req_q.wstrb[b]) begin
          if (b == 0) begin
            tbl_merged.addr[7:2] = tbl_req_q.wdata[7:2];
          end else begin
            tbl_merged.addr[8*b+:8] = tbl_req_q.wdata[8*b+:8];
          end
        end
      end
    end else begin
      for (int b = 0; b < 4; b++) begin
        if (tbl_req_q.wstrb[b]) begin
          tbl_merged.data[8*b+:8] = tbl_req_q.wdata[8*b+:8];
        end
      end
    end
  end

  assign pba_words = (PbaWords * 64)'(pba_q);

  // Form the read answer
  always_comb begin
    tbl_rdata = '0;
    if (tbl_req_q.pba) begin
      if (32'(tbl_req_q.addr[11:3]) < PbaWords) begin
        tbl_rdata = pba_words[64*tbl_req_q.addr[4:3]+:64];
      end
    end else if (tbl_in_range) begin
      if (!tbl_req_q.addr[3]) begin
        tbl_rdata = {tbl_entry_q.addr, 2'b00};
      end else begin
        tbl_rdata = {31'd0, mask_q[tbl_vector], tbl_entry_q.data};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbl_state_q == TblAnswer) begin
      tbl_rdata_q <= tbl_req_q.write ? '0 : tbl_rdata;
    end
  end

  // Answer each request once, in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_rvalid_q <= 1'b0;
    end else if (flr_clr) begin
      tbl_rvalid_q <= 1'b0;
    end else begin
      tbl_rvalid_q <= tbl_state_q == TblAnswer;
    end
  end

  always_comb begin
    msix_rsp_o        = '0;
    msix_rsp_o.ready  = tbl_ready;
    msix_rsp_o.rvalid = tbl_rvalid_q;
    msix_rsp_o.rdata  = tbl_rdata_q;
  end

  // Mask bits and entry valid bits
  // The mask bit resets to one. An FLR clears the table, a controller reset
  // keeps it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q        <= '1;
      entry_valid_q <= '0;
    end else if (flr_clr) begin
      mask_q        <= '1;
      entry_valid_q <= '0;
    end else begin
      if (take_mask_write) begin
        mask_q[VecIdxW'(take_entry)] <= msix_req_i.wdata[32];
      end
      if (tbl_ram_wr) begin
        entry_valid_q[tbl_vector] <= 1'b1;
      end
    end
  end

  // Share the RAM port
  assign ram_en = rd_valid_q || tbl_ram_rd || tbl_ram_wr;
  assign ram_we = !rd_valid_q && tbl_ram_wr;
  assign ram_addr = rd_valid_q ? rd_vector_q : tbl_vector;
  assign ram_wdata = tbl_merged;

  kh_sram_sp #(
      .Width($bits(entry_t)),
      .Depth(NumV)
  ) u_table (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Firmware window
  // --------------------------------------------------------------------------

  assign cd_words  = (CdWords * 32)'(cd_q);
  assign cd_offset = rb_req_i.addr - RegCdBase;
  assign cd_index  = cd_offset[4:2];

  kh_fw_window #(
      .evt_t     (logic [VecW-1:0]),
      .rb_req_t  (rb_req_t),
      .rb_rsp_t  (rb_rsp_t),
      .EvtDepth  (EvtDepth),
      .StatusAddr(RegStatus),
      .PopAddr   (RegEventPop)
  ) u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .rb_req_i   (rb_req_i),
      .rb_take_o  (rb_take),
      .rb_rdata_i (rb_rdata),
      .rb_err_i   (rb_err),
      .rb_rsp_o   (rb_rsp_o),
      .rb_busy_o  (rb_busy),
      .evt_valid_i(e1_bad),
      .evt_i      (e1_q.vector),
      .evt_valid_o(evt_valid),
      .evt_o      (evt_vector),
      .evt_count_o(evt_count),
      .overflow_o (evt_overflow),
      .irq_o      (irq_o)
  );

  always_comb begin
    rb_rdata = '0;
    rb_err   = 1'b0;
    if (rb_req_i.addr >= RegCdBase && rb_req_i.addr < RegCdBase + 12'(4 * CdWords)) begin
      rb_rdata = cd_words[32*cd_index+:32];
    end else begin
      unique case (rb_req_i.addr)
        RegCoalesce: rb_rdata = {1'b0, time_q, 8'd0, thr_q};
        RegMsgCount: begin
          rb_rdata = msg_count_q;
          rb_err   = rb_req_i.write;
        end
        RegStatus: rb_rdata = {30'd0, evt_overflow, evt_valid};
        RegEvent: begin
          rb_rdata = {evt_valid, 23'd0, evt_valid ? evt_vector : '0};
          rb_err   = rb_req_i.write;
        end
        RegEventPop: rb_rdata = '0;
        default: rb_err = 1'b1;
      endcase
    end
  end

  // Write settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_q  <= '0;
      time_q <= '0;
      cd_q   <= '0;
    end else if (rb_take && rb_req_i.write) begin
      if (rb_req_i.addr == RegCoalesce) begin
        if (rb_req_i.wstrb[0]) thr_q <= rb_req_i.wdata[7:0];
        if (&rb_req_i.wstrb[3:2]) time_q <= rb_req_i.wdata[30:16];
      end
      for (int w = 0; w < int'(CdWords); w++) begin
        if (rb_req_i.addr == RegCdBase + 12'(4 * w)) begin
          for (int b = 0; b < 32 && 32 * w + b < int'(NumV); b++) begin
            cd_q[32*w+b] <= rb_req_i.wdata[b];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Busy
  // --------------------------------------------------------------------------

  // Armed timers alone do not keep the clock on. Each time-base step wakes
  // the unit for the cycles it needs to see tb_now_i move.
  assign busy_o = e1_valid_q || e2_valid_q || (|want_q) || (|msg_req_q) || rd_valid_q ||
      ld_valid_q || head_valid || (tbl_state_q != TblIdle) || tbl_rvalid_q || rb_busy;

  // An armed timer asks for the time-base wake
  assign timer_run_o = |armed_q;

  // Pending bits of vectors whose own mask bit is clear wait only for the
  // function mask and MSI-X enable, which do not clock the unit. The top
  // level wakes the unit with this level while the function is open.
  assign pending_open_o = |(pba_q & ~mask_q);

  // Inputs this unit does not use
  logic unused_inputs;
  assign unused_inputs = ^{tb_tick_i, pm_ctl_i.stop_fetch, pm_ctl_i.drain, pm_ctl_i.quiesced,
                           msg_gnt, tbl_req_q.valid, cd_offset[11:5], cd_offset[1:0], evt_count};

`ifndef SYNTHESIS
  // The message queue never overflows
  assert property (@(posedge clk_i) disable iff (!rst_ni) msg_push |-> msg_in_ready);

  // A message never leaves for a vector masked when it was loaded
  assert property (@(posedge clk_i) disable iff (!rst_ni) msg_push |-> !masked[ld_vector_q]);

  // An offer starts only for an open vector
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    msix_valid_o && !offer_held_q |-> !masked[head_vector]);

  // An offer never starts with an entry read before a write of it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    msix_valid_o && !offer_held_q |-> !head_stale);

  // A vector is never read while a write of its entry waits
  assert property (@(posedge clk_i) disable iff (!rst_ni) msg_pick |-> !msg_hold[msg_idx]);

  // An offer stays, unchanged, until it is taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    msix_valid_o && !msix_ready_i && !clr_i |=> msix_valid_o && $stable(
      msix_msg_o
  ) || clr_i);

  // Only an offer that has not started goes back to the PBA
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_drop |-> !msix_valid_o);

  // A picked vector is not picked again in the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    msg_pick && !clr_i |=> !(msg_pick && msg_idx == $past(
      msg_idx
  )));

  // Every answer follows its own request
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_rvalid_q |-> $past(
      tbl_state_q
  ) == TblAnswer);

  // Only an FLR clear drops a taken table request
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_state_q != TblIdle && !flr_clr |=> tbl_state_q != TblIdle || tbl_rvalid_q);

  // An event beyond the table never reaches the vectors
  assert property (@(posedge clk_i) disable iff (!rst_ni) e2_valid_q |-> 32'(e2_vector_q) < NumV);

  // An armed vector holds unsignalled entries
  for (genvar v = 0; v < NumV; v++) begin : g_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q[v] |-> count_q[v] != '0);
  end

  // A wanted vector is never masked for longer than the cycle that moves it
  // to the PBA
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (want_q & masked) != '0 && !clr_i |=> ((want_q & $past(
      want_q & masked
  )) == '0) || clr_i);
`endif

endmodule

// SQ fetch slots and hand-off

module kh_sqarb_fetch
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type rd_req_t = kh_pkg::axi_rd_req_t,
    parameter type rd_rsp_t = kh_pkg::axi_rd_rsp_t,
    parameter type sqe_t = kh_pkg::kh_sqe_t,
    localparam int unsigned Slots = Cfg.fetch_slots,
    localparam int unsigned SlotIdxW = $clog2(Slots),
    localparam int unsigned SizeW = $clog2(Cfg.fetch_max + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic drain_i,

    // Slot reservation at grant and release of a cancelled grant
    input  logic                alloc_valid_i,
    input  logic [SlotIdxW-1:0] alloc_slot_i,
    input  logic                cancel_valid_i,
    input  logic [SlotIdxW-1:0] cancel_slot_i,
    output logic [   Slots-1:0] slot_busy_o,

    // Issued fetch
    input logic                issue_valid_i,
    input logic [SlotIdxW-1:0] issue_slot_i,
    input logic [    QidW-1:0] issue_qid_i,
    input logic [    QidW-1:0] issue_cqid_i,
    input logic [   QptrW-1:0] issue_pos_i,
    input logic [   SizeW-1:0] issue_count_i,
    input logic [   QptrW-1:0] issue_head_next_i,
    input logic [    PfnW-1:0] issue_pfn_i,
    input logic [PageOffW-1:0] issue_offset_i,

    // Queue create, which supersedes a fetch of its SQ still waiting for data
    input logic            create_valid_i,
    input logic [QidW-1:0] create_qid_i,

    // Fetch finished: last beat seen
    output logic             done_valid_o,
    output logic             done_err_o,
    output logic             done_drop_o,
    output logic             done_stale_o,
    output logic [ QidW-1:0] done_qid_o,
    output logic [ QidW-1:0] done_cqid_o,
    output logic [SizeW-1:0] done_count_o,
    output logic [QptrW-1:0] done_head_next_o,

    // Host read client
    output rd_req_t axi_rd_req_o,
    input  rd_rsp_t axi_rd_rsp_i,

    // Entries to kh_cmdctx, one channel per kind
    output sqe_t [NumSqeKinds-1:0] sqe_o,
    output logic [NumSqeKinds-1:0] sqe_valid_o,
    input  logic [NumSqeKinds-1:0] sqe_ready_i,

    output logic busy_o
);

  localparam int unsigned AdminSlot = Slots - 1;
  localparam int unsigned BeatIdxW = $clog2(2 * Cfg.fetch_max);
  localparam int unsigned EntryIdxW = $clog2(Cfg.fetch_max);
  localparam int unsigned RowW = SlotIdxW + BeatIdxW;
  localparam int unsigned IoDepth = 4;
  localparam int unsigned AdminDepth = 4;
  localparam logic [2:0] BeatSize32 = 3'd5;

  // Per-slot fetch record
  typedef struct packed {
    logic [QidW-1:0]  qid;
    logic [QidW-1:0]  cqid;
    logic [QptrW-1:0] pos;
    logic [SizeW-1:0] count;
    logic [QptrW-1:0] head_next;
  } slot_rec_t;

  // Entry meta travelling with a RAM read
  typedef struct packed {
    logic [QidW-1:0]  qid;
    logic [QidW-1:0]  cqid;
    logic [QptrW-1:0] pos;
  } entry_meta_t;

  logic alive_q;
  logic [Slots-1:0] busy_q;
  logic [Slots-1:0] busy_d;
  slot_rec_t [Slots-1:0] rec_q;
  logic [Slots-1:0][BeatIdxW-1:0] beat_q;
  logic [Slots-1:0] err_q;
  logic [Slots-1:0] stale_q;

  // AR queue
  axi_ax_t ar_in;
  logic ar_push;
  logic ar_in_ready;
  logic ar_valid;
  axi_ax_t ar_out;
  logic [$clog2(Slots+1)-1:0] ar_count;

  // R capture
  logic r_take;
  logic r_valid_q;
  logic [SlotIdxW-1:0] r_slot_q;
  logic [BeatW-1:0] r_data_q;
  logic r_err_q;
  logic r_last_q;
  logic r_final;
  logic r_bad;
  logic r_stale;
  logic r_drop;

  // Fetch buffer port
  logic ram_en;
  logic ram_we;
  logic [RowW-1:0] ram_addr;
  logic [BeatW-1:0] ram_rdata;

  // Completed fetches
  logic admin_ready_q;
  logic io_push;
  logic io_pop;
  logic io_valid;
  logic [SlotIdxW-1:0] io_slot;
  logic [$clog2(Slots+1)-1:0] io_count;
  logic io_in_ready;

  // Hand-off cursors for I/O and admin fetches
  logic hs_active_q;
  logic [SlotIdxW-1:0] hs_slot_q;
  logic [EntryIdxW-1:0] hs_entry_q;
  logic [EntryIdxW-1:0] adm_entry_q;
  logic hs_half_q;
  logic hs_adm_q;
  logic hs_start;
  logic pick_adm;
  logic pick_io;
  logic read_adm;
  logic [SlotIdxW-1:0] read_slot;
  logic [EntryIdxW-1:0] read_entry;
  logic hs_read;
  logic hs_last_read;
  logic [NumSqeKinds-1:0] out_room;
  logic rd_pend_q;
  logic rd_half_q;
  logic rd_adm_q;
  entry_meta_t rd_meta_q;
  logic [BeatW-1:0] low_q;
  logic [NumSqeKinds-1:0] out_push;
  logic [NumSqeKinds-1:0] out_in_ready;
  sqe_t out_in;
  logic [$clog2(IoDepth+1)-1:0] io_out_count;
  logic [$clog2(AdminDepth+1)-1:0] adm_out_count;
  logic out_clr;

  // Track reset release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Fetch records and AR
  // --------------------------------------------------------------------------

  // Record the fetch
  always_ff @(posedge clk_i) begin
    if (issue_valid_i) begin
      rec_q[issue_slot_i].qid       <= issue_qid_i;
      rec_q[issue_slot_i].cqid      <= issue_cqid_i;
      rec_q[issue_slot_i].pos       <= issue_pos_i;
      rec_q[issue_slot_i].count     <= issue_count_i;
      rec_q[issue_slot_i].head_next <= issue_head_next_i;
    end
  end

  // Build the AR
  // Each entry is 64 bytes, two 32-byte beats. ARID carries the slot in its
  // low bits and the multiplexer adds the client code on top.
  always_comb begin
    ar_in       = '0;
    ar_in.id    = HostIdW'(issue_slot_i);
    ar_in.addr  = {issue_pfn_i, issue_offset_i};
    ar_in.len   = 8'({issue_count_i, 1'b0} - 1'b1);
    ar_in.size  = BeatSize32;
    ar_in.burst = AxiBurstIncr;
  end

  assign ar_push = issue_valid_i;

  // The queue holds one AR per slot, so it never refuses a push
  kh_fifo #(
      .T    (axi_ax_t),
      .Depth(Slots)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (ar_push),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_in),
      .out_valid_o(ar_valid),
      .out_ready_i(axi_rd_rsp_i.ar_ready),
      .out_data_o (ar_out),
      .count_o    (ar_count)
  );

  always_comb begin
    axi_rd_req_o          = '0;
    axi_rd_req_o.ar       = ar_out;
    axi_rd_req_o.ar_valid = ar_valid;
    axi_rd_req_o.r_ready  = alive_q && !clr_i;
  end

  // --------------------------------------------------------------------------
  // R beats into the fetch buffer
  // --------------------------------------------------------------------------

  assign r_take = axi_rd_rsp_i.r_valid && axi_rd_req_o.r_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else if (clr_i) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take) begin
      r_slot_q <= SlotIdxW'(axi_rd_rsp_i.r.id);
      r_data_q <= axi_rd_rsp_i.r.data;
      r_err_q  <= axi_rd_rsp_i.r.resp != AxiRespOkay;
      r_last_q <= axi_rd_rsp_i.r.last;
    end
  end

  // Count beats and errors per slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      err_q  <= '0;
    end else if (clr_i) begin
      beat_q <= '0;
      err_q  <= '0;
    end else begin
      if (issue_valid_i) begin
        beat_q[issue_slot_i] <= '0;
        err_q[issue_slot_i]  <= 1'b0;
      end
      if (r_valid_q) begin
        beat_q[r_slot_q] <= beat_q[r_slot_q] + 1'b1;
        err_q[r_slot_q]  <= err_q[r_slot_q] | r_err_q;
      end
    end
  end

  // Mark fetches that a create of their SQ overtakes
  // The issue clears the mark last, because a mark set in the issue cycle
  // can only come from the record of the slot's previous fetch.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else if (clr_i) begin
      stale_q <= '0;
    end else begin
      for (int s = 0; s < int'(Slots); s++) begin
        if (create_valid_i && rec_q[s].qid == create_qid_i) begin
          stale_q[s] <= 1'b1;
        end
      end
      if (issue_valid_i) begin
        stale_q[issue_slot_i] <= 1'b0;
      end
    end
  end

  // Judge the last beat
  // A fetch that fails, ends while the controller drains, or belongs to an SQ
  // created again since its issue is freed here and never handed on. A create
  // in this very cycle counts too.
  assign r_final = r_valid_q && r_last_q;
  assign r_bad   = err_q[r_slot_q] || r_err_q;
  assign r_stale = stale_q[r_slot_q] || (create_valid_i && rec_q[r_slot_q].qid == create_qid_i);
  assign r_drop  = r_final && (r_bad || drain_i || r_stale);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
    end else if (clr_i) begin
      done_valid_o <= 1'b0;
    end else begin
      done_valid_o <= r_final;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_final) begin
      done_err_o       <= r_bad;
      done_drop_o      <= drain_i;
      done_stale_o     <= r_stale;
      done_qid_o       <= rec_q[r_slot_q].qid;
      done_cqid_o      <= rec_q[r_slot_q].cqid;
      done_count_o     <= rec_q[r_slot_q].count;
      done_head_next_o <= rec_q[r_slot_q].head_next;
    end
  end

  // Queue completed I/O fetches in completion order
  assign io_push = r_final && !r_drop && (r_slot_q != SlotIdxW'(AdminSlot));

  kh_fifo #(
      .T    (logic [SlotIdxW-1:0]),
      .Depth(Slots)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (io_push),
      .in_ready_o (io_in_ready),
      .in_data_i  (r_slot_q),
      .out_valid_o(io_valid),
      .out_ready_i(io_pop),
      .out_data_o (io_slot),
      .count_o    (io_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admin_ready_q <= 1'b0;
    end else if (clr_i) begin
      admin_ready_q <= 1'b0;
    end else if (r_final && !r_drop && (r_slot_q == SlotIdxW'(AdminSlot))) begin
      admin_ready_q <= 1'b1;
    end else if (hs_last_read && read_adm) begin
      admin_ready_q <= 1'b0;
    end else if (drain_i) begin
      admin_ready_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Hand-off to kh_cmdctx
  // --------------------------------------------------------------------------

  // Start the next I/O fetch
  // While the controller drains, completed fetches are popped and freed
  // without reading, so the unit can go idle.
  assign hs_start = !hs_active_q && io_valid;
  assign io_pop = io_valid && (hs_start || drain_i);

  // Pick the kind of the next entry, admin first
  // An entry is started only while its channel can take it and the one that
  // may still be in the read pipe. Its high half is read next, R writes first,
  // so an entry of either kind never waits for the other kind's channel.
  assign out_room[SqeIo] = io_out_count <= ($clog2(IoDepth + 1))'(IoDepth - 2);
  assign out_room[SqeAdmin] = adm_out_count <= ($clog2(AdminDepth + 1))'(AdminDepth - 2);
  assign pick_adm = admin_ready_q && out_room[SqeAdmin];
  assign pick_io = hs_active_q && out_room[SqeIo];
  assign read_adm = hs_half_q ? hs_adm_q : pick_adm;
  assign read_slot = read_adm ? SlotIdxW'(AdminSlot) : hs_slot_q;
  assign read_entry = read_adm ? adm_entry_q : hs_entry_q;
  assign hs_read = !r_valid_q && !drain_i && (hs_half_q || pick_adm || pick_io);
  assign hs_last_read = hs_read && hs_half_q &&
      (read_entry == EntryIdxW'(rec_q[read_slot].count - 1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hs_active_q <= 1'b0;
      hs_slot_q   <= '0;
      hs_entry_q  <= '0;
    end else if (clr_i) begin
      hs_active_q <= 1'b0;
      hs_slot_q   <= '0;
      hs_entry_q  <= '0;
    end else if (hs_start && !drain_i) begin
      hs_active_q <= 1'b1;
      hs_slot_q   <= io_slot;
      hs_entry_q  <= '0;
    end else if (hs_active_q && drain_i) begin
      hs_active_q <= 1'b0;
    end else if (hs_read && hs_half_q && !read_adm) begin
      hs_entry_q <= hs_entry_q + 1'b1;
      if (hs_last_read) begin
        hs_active_q <= 1'b0;
      end
    end
  end

  // Step the admin cursor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_entry_q <= '0;
    end else if (clr_i || drain_i || (hs_last_read && read_adm)) begin
      adm_entry_q <= '0;
    end else if (hs_read && hs_half_q && read_adm) begin
      adm_entry_q <= adm_entry_q + 1'b1;
    end
  end

  // Track the half and kind of the entry being read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hs_half_q <= 1'b0;
      hs_adm_q  <= 1'b0;
    end else if (clr_i || drain_i) begin
      hs_half_q <= 1'b0;
      hs_adm_q  <= 1'b0;
    end else if (hs_read) begin
      hs_half_q <= !hs_half_q;
      hs_adm_q  <= read_adm;
    end
  end

  // Share the one RAM port
  assign ram_en   = r_valid_q || hs_read;
  assign ram_we   = r_valid_q;
  assign ram_addr = r_valid_q ? {r_slot_q, beat_q[r_slot_q]} : {read_slot, read_entry, hs_half_q};

  kh_sram_sp #(
      .Width(BeatW),
      .Depth(Slots * 2 * Cfg.fetch_max)
  ) u_buf (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(r_data_q),
      .rdata_o(ram_rdata)
  );

  // Follow the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= 1'b0;
      rd_half_q <= 1'b0;
      rd_adm_q  <= 1'b0;
    end else if (clr_i) begin
      rd_pend_q <= 1'b0;
      rd_half_q <= 1'b0;
      rd_adm_q  <= 1'b0;
    end else begin
      rd_pend_q <= hs_read;
      rd_half_q <= hs_half_q;
      rd_adm_q  <= read_adm;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hs_read) begin
      rd_meta_q.qid  <= rec_q[read_slot].qid;
      rd_meta_q.cqid <= rec_q[read_slot].cqid;
      rd_meta_q.pos  <= rec_q[read_slot].pos + QptrW'(read_entry);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_pend_q && !rd_half_q) begin
      low_q <= ram_rdata;
    end
  end

  // Assemble the entry
  assign out_push[SqeIo] = rd_pend_q && rd_half_q && !rd_adm_q && !drain_i;
  assign out_push[SqeAdmin] = rd_pend_q && rd_half_q && rd_adm_q && !drain_i;

  always_comb begin
    out_in        = '0;
    out_in.sqe    = {ram_rdata, low_q};
    out_in.sqid   = rd_meta_q.qid;
    out_in.cqid   = rd_meta_q.cqid;
    out_in.sq_pos = rd_meta_q.pos;
  end

  // Entries queued when a drain starts stay until the clear. kh_cmdctx takes
  // nothing during a drain and expects an offered entry to be held, so they
  // are left out of busy_o instead.
  assign out_clr = clr_i;

  kh_fifo #(
      .T    (sqe_t),
      .Depth(IoDepth)
  ) u_io_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (out_clr),
      .in_valid_i (out_push[SqeIo]),
      .in_ready_o (out_in_ready[SqeIo]),
      .in_data_i  (out_in),
      .out_valid_o(sqe_valid_o[SqeIo]),
      .out_ready_i(sqe_ready_i[SqeIo]),
      .out_data_o (sqe_o[SqeIo]),
      .count_o    (io_out_count)
  );

  kh_fifo #(
      .T    (sqe_t),
      .Depth(AdminDepth)
  ) u_adm_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (out_clr),
      .in_valid_i (out_push[SqeAdmin]),
      .in_ready_o (out_in_ready[SqeAdmin]),
      .in_data_i  (out_in),
      .out_valid_o(sqe_valid_o[SqeAdmin]),
      .out_ready_i(sqe_ready_i[SqeAdmin]),
      .out_data_o (sqe_o[SqeAdmin]),
      .count_o    (adm_out_count)
  );

  // --------------------------------------------------------------------------
  // Slot ownership
  // --------------------------------------------------------------------------

  always_comb begin
    busy_d = busy_q;
    if (alloc_valid_i) begin
      busy_d[alloc_slot_i] = 1'b1;
    end
    if (cancel_valid_i) begin
      busy_d[cancel_slot_i] = 1'b0;
    end
    if (r_drop) begin
      busy_d[r_slot_q] = 1'b0;
    end
    if (hs_last_read) begin
      busy_d[read_slot] = 1'b0;
    end
    if (hs_active_q && drain_i) begin
      busy_d[hs_slot_q] = 1'b0;
    end
    if (admin_ready_q && drain_i) begin
      busy_d[AdminSlot] = 1'b0;
    end
    if (io_pop && drain_i) begin
      busy_d[io_slot] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else if (clr_i) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end

  assign slot_busy_o = busy_q;

  // Queue levels are bounded by the slot count and need no check here
  logic unused_levels;
  assign unused_levels = ^{ar_count, io_count};

  assign busy_o = (|busy_q) || r_valid_q || rd_pend_q || ((|sqe_valid_o) && !drain_i) || done_valid_o;

`ifndef SYNTHESIS
  // Queues sized by the slot count never refuse a push
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_push |-> ar_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) io_push |-> io_in_ready);

  // Output queues have room for every assembled entry
  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_push & ~out_in_ready) == '0);

  // Each channel carries entries of its own kind
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sqe_valid_o[SqeAdmin] |-> sqe_o[SqeAdmin].sqid == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sqe_valid_o[SqeIo] |-> sqe_o[SqeIo].sqid != '0);

  // A complete admin fetch is read while its channel has room, whatever the
  // I/O cursor waits for
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    admin_ready_q && out_room[SqeAdmin] && !hs_half_q && !r_valid_q && !drain_i |->
    hs_read && read_adm);

  // An I/O fetch is read while its channel has room and no admin entry goes first
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hs_active_q && out_room[SqeIo] && !pick_adm && !hs_half_q && !r_valid_q && !drain_i |->
    hs_read && !read_adm);

  // The high half of an entry is the next read, of the same kind
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hs_half_q && !r_valid_q && !drain_i |-> hs_read && (read_adm == hs_adm_q));

  // Slots are reserved before use and only free ones are reserved
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !busy_q[alloc_slot_i]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i |-> busy_q[issue_slot_i]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> busy_q[r_slot_q]);

  // R beats stay inside their fetch
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_q |-> beat_q[r_slot_q] < BeatIdxW'({rec_q[r_slot_q].count, 1'b0} - 1'b1) || r_last_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_final |-> beat_q[r_slot_q] == BeatIdxW'({rec_q[r_slot_q].count, 1'b0} - 1'b1));

  // Hand-off reads only a slot that is owned
  assert property (@(posedge clk_i) disable iff (!rst_ni) hs_active_q |-> busy_q[hs_slot_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) admin_ready_q |-> busy_q[AdminSlot]);

  // Output channels hold their entries until taken
  for (genvar k = 0; k < NumSqeKinds; k++) begin : g_out_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sqe_valid_o[k] && !sqe_ready_i[k] && !out_clr |=> sqe_valid_o[k] && $stable(
        sqe_o[k]
    ));
  end

  // AR channel holds until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rd_req_o.ar_valid && !axi_rd_rsp_i.ar_ready && !clr_i |=>
    axi_rd_req_o.ar_valid && $stable(
      axi_rd_req_o.ar
  ));
`endif

endmodule

// Buffer slot allocator and owner table

module kh_buf_alloc
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter int unsigned NumClients = 5,
    localparam int unsigned Slots = Cfg.slots,
    localparam int unsigned ClassCntW = $clog2(Slots + 1),
    localparam int unsigned ClientW = $clog2(NumClients),
    localparam int unsigned SlotIdxW = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Operations, one granted per cycle, answered in the next cycle
    input  logic [NumClients-1:0]            op_valid_i,
    output logic [NumClients-1:0]            op_ready_o,
    input  logic [NumClients-1:0][      3:0] op_code_i,
    input  logic [NumClients-1:0][SlotW-1:0] op_slot_i,
    input  logic [NumClients-1:0][ TagW-1:0] op_tag_i,
    input  logic [NumClients-1:0]            op_flag_i,
    output logic [NumClients-1:0]            rsp_valid_o,
    output logic                             rsp_ok_o,
    output logic                             rsp_retry_o,
    output logic [     SlotW-1:0]            rsp_slot_o,

    // Write slot held for the next host chunk, claimed by port 0
    output logic             resv_valid_o,
    output logic [SlotW-1:0] resv_slot_o,
    input  logic             claim_i,
    input  logic [ TagW-1:0] claim_tag_i,

    // Slot state for the back-end checks and readback
    output logic [    Slots-1:0]      be_write_ok_o,
    output logic [    Slots-1:0]      be_read_ok_o,
    output logic [    Slots-1:0][2:0] state_o,
    output logic [    Slots-1:0][1:0] class_o,
    output logic [ClassCntW-1:0]      rd_count_o,
    output logic [ClassCntW-1:0]      wr_count_o,
    output logic [ClassCntW-1:0]      fw_count_o,

    // Owner readback, data in the next cycle
    input  logic             fw_owner_re_i,
    input  logic [SlotW-1:0] fw_owner_slot_i,
    output logic [ TagW-1:0] fw_owner_o
);

  // Operation codes, 0 is unused since port 0 claims its held slot
  localparam logic [3:0] OpAllocRd = 4'd1;
  localparam logic [3:0] OpAllocFw = 4'd2;
  localparam logic [3:0] OpHandoff = 4'd3;
  localparam logic [3:0] OpSetReady = 4'd4;
  localparam logic [3:0] OpDrain = 4'd5;
  localparam logic [3:0] OpFree = 4'd6;
  localparam logic [3:0] OpCheckFw = 4'd7;

  // Clients
  localparam int unsigned ClientHostWr = 0;
  localparam int unsigned ClientHostRd = 1;
  localparam int unsigned ClientMedia = 2;
  localparam int unsigned ClientFw = 3;
  localparam int unsigned ClientMediaAlloc = 4;

  // Slot states. MEDIA is split by class, so the class of a slot in use
  // follows from its state and needs no storage.
  typedef enum logic [2:0] {
    SlotFreeSt = 3'd0,
    SlotHostFill = 3'd1,
    SlotMediaWr = 3'd2,
    SlotReady = 3'd3,
    SlotHostDrain = 3'd4,
    SlotFwOwned = 3'd5,
    SlotMediaRd = 3'd6
  } slot_state_e;

  // Slot classes
  localparam logic [1:0] ClassRd = 2'd0;
  localparam logic [1:0] ClassWr = 2'd1;
  localparam logic [1:0] ClassFw = 2'd2;

  localparam int RdOpenCap = int'(Cfg.rd_slot_cap) - int'(Cfg.walker_reserve);

  function automatic logic [1:0] class_of(slot_state_e st);
    unique case (st)
      SlotHostFill, SlotMediaWr: return ClassWr;
      SlotFwOwned: return ClassFw;
      default: return ClassRd;
    endcase
  endfunction

  slot_state_e [Slots-1:0] state_q;
  logic [Slots-1:0] free_q;
  logic [SlotW-1:0] cand_q;
  logic cand_valid_q;
  logic [ClassCntW-1:0] rd_count_q;
  logic [ClassCntW-1:0] wr_count_q;
  logic [ClassCntW-1:0] fw_count_q;
  logic resv_valid_q;
  logic [SlotW-1:0] resv_slot_q;

  // --------------------------------------------------------------------------
  // Grant stage
  // --------------------------------------------------------------------------

  logic [NumClients-1:0] req;
  logic [NumClients-1:0] gnt;
  logic [ClientW-1:0] gnt_idx;
  logic gnt_valid;
  logic [SlotW-1:0] gnt_slot;
  logic fw_alloc_open;

  // Register the granted operation for the execute stage
  logic e_valid_q;
  logic [ClientW-1:0] e_client_q;
  logic [3:0] e_code_q;
  logic [SlotW-1:0] e_slot_q;
  logic [TagW-1:0] e_tag_q;
  logic e_flag_q;

  // Hold read allocations and the port 0 slot back while a firmware
  // allocation is offered or executed. A slot taken in the cycle before its
  // execute stage leaves its candidate stale, and without this the retries
  // could go on for as long as read allocations arrive.
  assign fw_alloc_open = (op_valid_i[ClientFw] && (op_code_i[ClientFw] == OpAllocFw)) ||
      (e_valid_q && (e_client_q == ClientW'(ClientFw)) && (e_code_q == OpAllocFw));

  always_comb begin
    req = op_valid_i;
    req[ClientMediaAlloc] = op_valid_i[ClientMediaAlloc] && !fw_alloc_open;
  end

  kh_rr_arb #(
      .N(NumClients)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .advance_i(1'b1)
  );

  assign op_ready_o = gnt & {NumClients{!clr_i}};
  assign gnt_valid  = (|req) && !clr_i;
  assign gnt_slot   = op_slot_i[gnt_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
    end else if (clr_i) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= gnt_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gnt_valid) begin
      e_client_q <= gnt_idx;
      e_code_q   <= op_code_i[gnt_idx];
      e_slot_q   <= gnt_slot;
      e_tag_q    <= op_tag_i[gnt_idx];
      e_flag_q   <= op_flag_i[gnt_idx];
    end
  end

  // --------------------------------------------------------------------------
  // Owner table
  // --------------------------------------------------------------------------

  logic owner_we;
  logic [SlotIdxW-1:0] owner_waddr;
  logic [TagW-1:0] owner_wdata;
  logic [TagW-1:0] owner_rdata;
  logic owner_we_q;
  logic [SlotIdxW-1:0] owner_waddr_q;
  logic [TagW-1:0] owner_wdata_q;
  logic do_alloc;

  // Copy for the operations, read at the grant
  kh_rf_1r1w #(
      .Width(TagW),
      .Depth(Slots)
  ) u_owner_op (
      .clk_i  (clk_i),
      .re_i   (gnt_valid),
      .raddr_i(gnt_slot[SlotIdxW-1:0]),
      .rdata_o(owner_rdata),
      .we_i   (owner_we),
      .waddr_i(owner_waddr),
      .wdata_i(owner_wdata)
  );

  // Copy for the firmware window
  kh_rf_1r1w #(
      .Width(TagW),
      .Depth(Slots)
  ) u_owner_fw (
      .clk_i  (clk_i),
      .re_i   (fw_owner_re_i),
      .raddr_i(fw_owner_slot_i[SlotIdxW-1:0]),
      .rdata_o(fw_owner_o),
      .we_i   (owner_we),
      .waddr_i(owner_waddr),
      .wdata_i(owner_wdata)
  );

  // One write per cycle: an allocation in the execute stage or the claim of
  // port 0. The claim wins, and the allocation is answered with a retry.
  assign owner_we = (do_alloc || claim_i) && !clr_i;
  assign owner_waddr = claim_i ? resv_slot_q[SlotIdxW-1:0] : cand_q[SlotIdxW-1:0];
  assign owner_wdata = claim_i ? claim_tag_i : e_tag_q;

  // Keep the write of the grant cycle, which the table read did not see
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_we_q <= 1'b0;
    end else begin
      owner_we_q <= owner_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (owner_we) begin
      owner_waddr_q <= owner_waddr;
      owner_wdata_q <= owner_wdata;
    end
  end

  // --------------------------------------------------------------------------
  // Execute stage
  // --------------------------------------------------------------------------

  logic [SlotIdxW-1:0] e_idx;
  logic e_in_range;
  slot_state_e cur_state;
  logic [1:0] cur_class;
  logic [TagW-1:0] cur_owner;
  logic e_op;

  // A client keeps offering its allocation until it is answered, so the
  // offer granted in the cycle of a successful answer is dropped here
  logic last_alloc_q;
  logic [ClientW-1:0] last_client_q;
  logic e_is_alloc;
  logic e_drop;

  assign e_is_alloc = (e_code_q == OpAllocRd) || (e_code_q == OpAllocFw);
  assign e_drop = e_is_alloc && last_alloc_q && (last_client_q == e_client_q);

  assign e_idx = e_slot_q[SlotIdxW-1:0];
  assign e_in_range = (32'(e_slot_q) < Slots);
  assign e_op = e_valid_q && !clr_i && !e_drop;
  assign cur_state = state_q[e_idx];
  assign cur_class = class_of(cur_state);
  assign cur_owner = (owner_we_q && owner_waddr_q == e_idx) ? owner_wdata_q : owner_rdata;

  logic cand_ok;
  logic alloc_cap;
  logic alloc_ok;
  logic do_free;
  logic do_move;
  logic ok;
  slot_state_e alloc_state;
  slot_state_e move_state;
  logic free_legal;

  // The candidate is the lowest free slot seen a cycle ago, so it is checked
  // against the current free map to avoid handing out a slot twice. A stale or
  // missing candidate gets a retry, not a refusal, because the map may hold a
  // free slot that the candidate has not caught up with yet.
  assign cand_ok = cand_valid_q && free_q[cand_q[SlotIdxW-1:0]];

  // Free is legal only from the states the freeing path owns
  always_comb begin
    free_legal = 1'b0;
    unique case (e_client_q)
      ClientW'(ClientHostWr): free_legal = (cur_state == SlotHostFill);
      ClientW'(ClientHostRd): free_legal = (cur_state == SlotHostDrain) || (cur_state == SlotReady);
      ClientW'(ClientMedia):
      free_legal = (cur_state == SlotMediaWr) || (cur_state == SlotMediaRd) ||
          (cur_state == SlotReady);
      ClientW'(ClientFw): free_legal = (cur_state == SlotFwOwned);
      default: free_legal = 1'b0;
    endcase
  end

  always_comb begin
    alloc_cap = 1'b0;
    alloc_ok = 1'b0;
    do_alloc = 1'b0;
    do_free = 1'b0;
    do_move = 1'b0;
    ok = 1'b0;
    alloc_state = SlotMediaRd;
    move_state = cur_state;
    unique case (e_code_q)
      OpAllocRd: begin
        alloc_cap = e_flag_q ? (int'(rd_count_q) < int'(Cfg.rd_slot_cap)) :
            (int'(rd_count_q) < RdOpenCap);
        alloc_ok = cand_ok && alloc_cap;
        alloc_state = SlotMediaRd;
        ok = alloc_ok && !claim_i;
        do_alloc = ok;
      end
      OpAllocFw: begin
        alloc_cap = (32'(fw_count_q) < Cfg.fw_slot_cap);
        alloc_ok = cand_ok && alloc_cap;
        alloc_state = SlotFwOwned;
        ok = alloc_ok && !claim_i;
        do_alloc = ok;
      end
      OpHandoff: begin
        ok = e_in_range && (cur_state == SlotHostFill) && (cur_owner == e_tag_q);
        move_state = SlotMediaWr;
        do_move = ok;
      end
      OpSetReady: begin
        ok = e_in_range && (cur_state == SlotMediaRd);
        move_state = SlotReady;
        do_move = ok;
      end
      OpDrain: begin
        ok = e_in_range && (cur_state == SlotReady) && (cur_owner == e_tag_q);
        move_state = SlotHostDrain;
        do_move = ok;
      end
      OpCheckFw: begin
        ok = e_in_range && (cur_state == SlotFwOwned) && (cur_owner == e_tag_q);
      end
      OpFree: begin
        ok = e_in_range && free_legal && (cur_owner == e_tag_q);
        do_free = ok;
      end
      default: ok = 1'b0;
    endcase
    if (!e_op) begin
      do_alloc = 1'b0;
      do_free  = 1'b0;
      do_move  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_alloc_q <= 1'b0;
    end else begin
      last_alloc_q <= do_alloc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_alloc) begin
      last_client_q <= e_client_q;
    end
  end

  // Answer the client granted in the previous cycle
  for (genvar c = 0; c < NumClients; c++) begin : g_rsp
    assign rsp_valid_o[c] = e_op && (e_client_q == ClientW'(c));
  end

  assign rsp_ok_o = ok;
  assign rsp_retry_o = alloc_cap && (claim_i || !cand_ok);
  assign rsp_slot_o = e_is_alloc ? cand_q : e_slot_q;

  // --------------------------------------------------------------------------
  // Held write slot
  // --------------------------------------------------------------------------

  // Take the candidate for port 0 in a cycle that allocates nothing else, so
  // its header is taken without waiting for an operation. The held slot stays
  // FREE and uncounted until the claim, so the write cap stays exact.
  logic resv_take;

  assign resv_take = !resv_valid_q && cand_ok && !do_alloc && !clr_i && !fw_alloc_open &&
      (32'(wr_count_q) < Cfg.wr_slot_cap);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_valid_q <= 1'b0;
      resv_slot_q  <= '0;
    end else if (clr_i) begin
      resv_valid_q <= 1'b0;
      resv_slot_q  <= '0;
    end else if (resv_take) begin
      resv_valid_q <= 1'b1;
      resv_slot_q  <= cand_q;
    end else if (claim_i) begin
      resv_valid_q <= 1'b0;
    end
  end

  assign resv_valid_o = resv_valid_q;
  assign resv_slot_o  = resv_slot_q;

  // --------------------------------------------------------------------------
  // Slot states and free map
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: SlotFreeSt};
      free_q  <= '1;
    end else if (clr_i) begin
      state_q <= '{default: SlotFreeSt};
      free_q  <= '1;
    end else begin
      if (do_alloc) begin
        state_q[cand_q[SlotIdxW-1:0]] <= alloc_state;
        free_q[cand_q[SlotIdxW-1:0]]  <= 1'b0;
      end
      if (resv_take) begin
        free_q[cand_q[SlotIdxW-1:0]] <= 1'b0;
      end
      if (claim_i) begin
        state_q[resv_slot_q[SlotIdxW-1:0]] <= SlotHostFill;
      end
      if (do_move) begin
        state_q[e_idx] <= move_state;
      end
      if (do_free) begin
        state_q[e_idx] <= SlotFreeSt;
        free_q[e_idx]  <= 1'b1;
      end
    end
  end

  // Count slots per class
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_count_q <= '0;
      wr_count_q <= '0;
      fw_count_q <= '0;
    end else if (clr_i) begin
      rd_count_q <= '0;
      wr_count_q <= '0;
      fw_count_q <= '0;
    end else begin
      if (do_alloc && e_code_q == OpAllocRd) begin
        rd_count_q <= rd_count_q + 1'b1;
      end
      if (do_alloc && e_code_q == OpAllocFw) begin
        fw_count_q <= fw_count_q + 1'b1;
      end
      if (do_free && cur_class == ClassRd) begin
        rd_count_q <= rd_count_q - 1'b1;
      end
      if (do_free && cur_class == ClassFw) begin
        fw_count_q <= fw_count_q - 1'b1;
      end

      // Count a claim and a write free that meet in one cycle
      if (claim_i != (do_free && cur_class == ClassWr)) begin
        wr_count_q <= claim_i ? wr_count_q + 1'b1 : wr_count_q - 1'b1;
      end
    end
  end

  // Find the next free slot from the registered map
  logic [SlotW-1:0] first_free;

  always_comb begin
    first_free = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        first_free = SlotW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '0;
      cand_valid_q <= 1'b0;
    end else if (clr_i) begin
      cand_q <= '0;
      cand_valid_q <= 1'b0;
    end else begin
      cand_q <= first_free;
      cand_valid_q <= |free_q;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  // Report both MEDIA states as MEDIA, and a FREE slot as the read class
  for (genvar s = 0; s < Slots; s++) begin : g_out
    assign be_write_ok_o[s] = (state_q[s] == SlotMediaRd);
    assign be_read_ok_o[s] = (state_q[s] == SlotMediaWr);
    assign state_o[s] = (state_q[s] == SlotMediaRd) ? 3'(SlotMediaWr) : state_q[s];
    assign class_o[s] = class_of(state_q[s]);
  end

  assign rd_count_o = rd_count_q;
  assign wr_count_o = wr_count_q;
  assign fw_count_o = fw_count_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // Caps and reserve leave slots for commands that hold a walker: open reads,
  // firmware slots and the held write slot never take every slot
  if (RdOpenCap < 1 || Cfg.walker_reserve < Cfg.walkers) begin : g_reserve_check
    $error(
        "kh_buf_alloc: read cap %0d must exceed the walker reserve %0d, which covers %0d walkers",
        Cfg.rd_slot_cap,
        Cfg.walker_reserve,
        Cfg.walkers
    );
  end
  if (RdOpenCap + int'(Cfg.fw_slot_cap) + 1 + int'(Cfg.walkers) > int'(Slots)) begin : g_cap_check
    $error(
        "kh_buf_alloc: %0d open read, %0d firmware and 1 held slot leave fewer than %0d of %0d slots",
        RdOpenCap,
        Cfg.fw_slot_cap,
        Cfg.walkers,
        Slots
    );
  end
  if (Cfg.rd_slot_cap > Slots || Cfg.wr_slot_cap > Slots) begin : g_class_check
    $error("kh_buf_alloc: a class cap is above the %0d slots", Slots);
  end

`ifndef SYNTHESIS
  // Only free slots are allocated, so no slot has two owners
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_alloc |-> state_q[cand_q[SlotIdxW-1:0]] == SlotFreeSt)
  else $error("slot %0d allocated while held", cand_q);

  // The free map matches the states, apart from the held slot
  for (genvar s = 0; s < Slots; s++) begin : g_map_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (free_q[s] || (resv_valid_q && resv_slot_q == SlotW'(s))) == (state_q[s] == SlotFreeSt));
  end

  // Every allocation and the held slot take a slot that is in the free map
  // in that cycle, so a candidate one cycle old is never taken twice
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_alloc |-> free_q[cand_q[SlotIdxW-1:0]]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resv_take |-> free_q[cand_q[SlotIdxW-1:0]]);

  // A claim takes the held slot, which stays free of other operations, and
  // never meets an allocation at the single owner write port
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_i |-> resv_valid_q && !clr_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_i |-> !do_alloc);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resv_valid_q && (do_move || do_free) |-> e_slot_q != resv_slot_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resv_valid_q |-> 32'(wr_count_q) < Cfg.wr_slot_cap);

  // An allocation under its cap is answered with a slot or a retry, never refused
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    e_op && e_is_alloc |-> (ok || rsp_retry_o) == alloc_cap);
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_op && rsp_retry_o |-> e_is_alloc && !ok);

  // Class counts stay under the caps
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rd_count_q) <= Cfg.rd_slot_cap);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wr_count_q) <= Cfg.wr_slot_cap);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fw_count_q) <= Cfg.fw_slot_cap);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(rd_count_q) + 32'(wr_count_q) + 32'(fw_count_q) + 32'(resv_valid_q) + 32'($countones(
      free_q
  )) == Slots);

  // Answer a firmware allocation within 18 cycles of its first offer while the
  // free map holds a slot, so that it ends within 20 cycles of its SLOT_OP
  // write. Only a read allocation granted before the first offer can leave a
  // candidate stale, so a retried allocation retries again only for a claim.
  localparam int unsigned FwAllocWait = 18;

  logic fw_answer;
  logic sva_fw_retried_q;
  int unsigned sva_fw_wait_q;

  assign fw_answer = e_op && (e_client_q == ClientW'(ClientFw)) && (e_code_q == OpAllocFw);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_fw_wait_q <= 0;
      sva_fw_retried_q <= 1'b0;
    end else if (clr_i || !fw_alloc_open || (fw_answer && !rsp_retry_o)) begin
      sva_fw_wait_q <= 0;
      sva_fw_retried_q <= 1'b0;
    end else begin
      sva_fw_wait_q <= (free_q == '0) ? 0 : sva_fw_wait_q + 1;
      sva_fw_retried_q <= sva_fw_retried_q || fw_answer;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) fw_answer |-> sva_fw_wait_q <= FwAllocWait)
  else
    $error(
        "firmware allocation answered %0d cycles after its offer with a slot free", sva_fw_wait_q
    );
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fw_answer && sva_fw_retried_q && cand_valid_q |-> cand_ok);

  // Granted slots name the table, and the media allocation client only allocates read slots
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid_i[ClientMediaAlloc] |-> op_code_i[ClientMediaAlloc] == OpAllocRd);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fw_owner_re_i |-> 32'(fw_owner_slot_i) < Slots);
`endif

  // --------------------------------------------------------------------------
  // Ownership twins of the formal proof
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Both owner copies hold the owner of every slot in use, which it keeps until it is freed
  logic [Slots-1:0][TagW-1:0] sva_owner_op;
  logic [Slots-1:0][TagW-1:0] sva_owner_fw;

  for (genvar s = 0; s < Slots; s++) begin : g_owner_asrt
    assign sva_owner_op[s] = u_owner_op.g_flops.mem_q[s];
    assign sva_owner_fw[s] = u_owner_fw.g_flops.mem_q[s];

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[s] != SlotFreeSt |-> sva_owner_op[s] == sva_owner_fw[s]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[s] != SlotFreeSt && !clr_i |=> state_q[s] == SlotFreeSt ||
        sva_owner_op[s] == $past(
        sva_owner_op[s]
    ));
  end

  // Only the owner tag frees a slot, as the table holds it
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_free |-> e_tag_q == sva_owner_op[e_idx])
  else $error("slot %0d freed by tag %0d, owner %0d", e_idx, e_tag_q, sva_owner_op[e_idx]);

  // The slot held for port 0 stays FREE and is never allocated
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resv_valid_q |-> state_q[resv_slot_q[SlotIdxW-1:0]] == SlotFreeSt);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_alloc |-> !(resv_valid_q && cand_q == resv_slot_q));
`endif

`ifdef FORMAL
  // Sum the free slots and map the free states
  logic [ClassCntW-1:0] formal_free_count;
  logic [Slots-1:0] formal_free_map;
  logic [Slots-1:0] formal_resv_map;
  logic [Slots-1:0] formal_state_ok;

  for (genvar s = 0; s < Slots; s++) begin : g_formal_map
    assign formal_free_map[s] = (state_q[s] == SlotFreeSt);
    assign formal_resv_map[s] = resv_valid_q && (resv_slot_q == SlotW'(s));
    assign formal_state_ok[s] = (state_q[s] != 3'd7);
  end

  always_comb begin
    formal_free_count = '0;
    for (int s = 0; s < Slots; s++) begin
      formal_free_count = formal_free_count + ClassCntW'(free_q[s]);
    end
  end

  // Keep the free map, the held slot and the class counts in step with the states
  always_comb begin
    if (rst_ni) begin
      free_map :
      assert ((free_q | formal_resv_map) == formal_free_map && (free_q & formal_resv_map) == '0);
      slot_sum :
      assert (32'(rd_count_q) + 32'(wr_count_q) + 32'(fw_count_q) + 32'(resv_valid_q) +
                         32'(formal_free_count) == Slots);
      cand_range : assert (32'(cand_q) < Slots);
      resv_range : assert (32'(resv_slot_q) < Slots);
      state_range : assert (&formal_state_ok);
    end
  end

  // Keep both owner copies equal for every slot in use
  for (genvar s = 0; s < Slots; s++) begin : g_formal_owner
    always_comb begin
      if (rst_ni && state_q[s] != SlotFreeSt) begin
        owner_copies : assert (u_owner_op.g_flops.mem_q[s] == u_owner_fw.g_flops.mem_q[s]);
      end
    end
  end
`endif

endmodule

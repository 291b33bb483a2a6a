// Buffer slot allocator and owner table

module kh_buf_alloc
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter int unsigned NumClients = 5,
    localparam int unsigned Slots = Cfg.slots,
    localparam int unsigned ClassCntW = $clog2(Slots + 1),
    localparam int unsigned ClientW = $clog2(NumClients)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Operations, one granted per cycle, result with the grant
    input  logic [NumClients-1:0]            op_valid_i,
    output logic [NumClients-1:0]            op_ready_o,
    input  logic [NumClients-1:0][      3:0] op_code_i,
    input  logic [NumClients-1:0][SlotW-1:0] op_slot_i,
    input  logic [NumClients-1:0][ TagW-1:0] op_tag_i,
    input  logic [NumClients-1:0]            op_flag_i,
    output logic                             op_ok_o,
    output logic [     SlotW-1:0]            op_slot_o,

    // Write slot held for the next host chunk, claimed by port 0
    output logic             resv_valid_o,
    output logic [SlotW-1:0] resv_slot_o,
    input  logic             claim_i,
    input  logic [ TagW-1:0] claim_tag_i,

    // Slot state for the back-end checks and readback
    output logic [    Slots-1:0]           be_write_ok_o,
    output logic [    Slots-1:0]           be_read_ok_o,
    output logic [    Slots-1:0][     2:0] state_o,
    output logic [    Slots-1:0][     1:0] class_o,
    output logic [    Slots-1:0][TagW-1:0] owner_o,
    output logic [ClassCntW-1:0]           rd_count_o,
    output logic [ClassCntW-1:0]           wr_count_o,
    output logic [ClassCntW-1:0]           fw_count_o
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

  // Slot states
  typedef enum logic [2:0] {
    SlotFreeSt = 3'd0,
    SlotHostFill = 3'd1,
    SlotMedia = 3'd2,
    SlotReady = 3'd3,
    SlotHostDrain = 3'd4,
    SlotFwOwned = 3'd5
  } slot_state_e;

  // Slot classes
  localparam logic [1:0] ClassRd = 2'd0;
  localparam logic [1:0] ClassWr = 2'd1;
  localparam logic [1:0] ClassFw = 2'd2;

  localparam int unsigned RdOpenCap = Cfg.rd_slot_cap - Cfg.walker_reserve;

  slot_state_e [Slots-1:0] state_q;
  logic [Slots-1:0][1:0] class_q;
  logic [Slots-1:0][TagW-1:0] owner_q;
  logic [Slots-1:0] free_q;
  logic [SlotW-1:0] cand_q;
  logic cand_valid_q;
  logic [ClassCntW-1:0] rd_count_q;
  logic [ClassCntW-1:0] wr_count_q;
  logic [ClassCntW-1:0] fw_count_q;
  logic resv_valid_q;
  logic [SlotW-1:0] resv_slot_q;

  // --------------------------------------------------------------------------
  // Client arbitration
  // --------------------------------------------------------------------------

  logic [NumClients-1:0] gnt;
  logic [ClientW-1:0] gnt_idx;
  logic op_valid;
  logic [3:0] code;
  logic [SlotW-1:0] slot;
  logic [TagW-1:0] tag;
  logic flag;
  slot_state_e cur_state;
  logic [1:0] cur_class;
  logic [TagW-1:0] cur_owner;

  kh_rr_arb #(
      .N(NumClients)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (op_valid_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .advance_i(1'b1)
  );

  assign op_ready_o = gnt & {NumClients{!clr_i}};
  assign op_valid = (|op_valid_i) && !clr_i;
  assign code = op_code_i[gnt_idx];
  assign slot = op_slot_i[gnt_idx];
  assign tag = op_tag_i[gnt_idx];
  assign flag = op_flag_i[gnt_idx];
  assign cur_state = state_q[slot];
  assign cur_class = class_q[slot];
  assign cur_owner = owner_q[slot];

  // --------------------------------------------------------------------------
  // Operation decode
  // --------------------------------------------------------------------------

  logic cand_ok;
  logic do_alloc;
  logic do_free;
  logic do_move;
  logic ok;
  slot_state_e alloc_state;
  logic [1:0] alloc_class;
  slot_state_e move_state;
  logic free_legal;

  // The candidate is the lowest free slot seen a cycle ago, so it is checked
  // against the current free map to avoid handing out a slot twice.
  assign cand_ok = cand_valid_q && free_q[cand_q];

  // Free is legal only from the states the freeing path owns
  always_comb begin
    free_legal = 1'b0;
    unique case (gnt_idx)
      ClientW'(ClientHostWr): free_legal = (cur_state == SlotHostFill);
      ClientW'(ClientHostRd): free_legal = (cur_state == SlotHostDrain) || (cur_state == SlotReady);
      ClientW'(ClientMedia): free_legal = (cur_state == SlotMedia) || (cur_state == SlotReady);
      ClientW'(ClientFw): free_legal = (cur_state == SlotFwOwned);
      default: free_legal = 1'b0;
    endcase
  end

  always_comb begin
    do_alloc = 1'b0;
    do_free = 1'b0;
    do_move = 1'b0;
    ok = 1'b0;
    alloc_state = SlotHostFill;
    alloc_class = ClassWr;
    move_state = cur_state;
    unique case (code)
      OpAllocRd: begin
        ok = cand_ok && (flag ? (32'(rd_count_q) < Cfg.rd_slot_cap) :
                                (32'(rd_count_q) < RdOpenCap));
        alloc_state = SlotMedia;
        alloc_class = ClassRd;
        do_alloc = ok;
      end
      OpAllocFw: begin
        ok = cand_ok && (32'(fw_count_q) < Cfg.fw_slot_cap);
        alloc_state = SlotFwOwned;
        alloc_class = ClassFw;
        do_alloc = ok;
      end
      OpHandoff: begin
        ok = (cur_state == SlotHostFill) && (cur_owner == tag);
        move_state = SlotMedia;
        do_move = ok;
      end
      OpSetReady: begin
        ok = (cur_state == SlotMedia) && (cur_class == ClassRd);
        move_state = SlotReady;
        do_move = ok;
      end
      OpDrain: begin
        ok = (cur_state == SlotReady) && (cur_owner == tag);
        move_state = SlotHostDrain;
        do_move = ok;
      end
      OpCheckFw: begin
        ok = (cur_state == SlotFwOwned) && (cur_owner == tag);
      end
      OpFree: begin
        ok = free_legal && (cur_owner == tag);
        do_free = ok;
      end
      default: ok = 1'b0;
    endcase
    if (!op_valid) begin
      do_alloc = 1'b0;
      do_free  = 1'b0;
      do_move  = 1'b0;
    end
  end

  assign op_ok_o   = ok;
  assign op_slot_o = ((code == OpAllocRd) || (code == OpAllocFw)) ? cand_q : slot;

  // --------------------------------------------------------------------------
  // Held write slot
  // --------------------------------------------------------------------------

  // Take the candidate for port 0 in a cycle that allocates nothing else, so
  // its header is taken without waiting for an operation. The held slot stays
  // FREE and uncounted until the claim, so the write cap stays exact.
  logic resv_take;

  assign resv_take = !resv_valid_q && cand_ok && !do_alloc && !clr_i &&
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
  // Slot table
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: SlotFreeSt};
      class_q <= '0;
      free_q  <= '1;
    end else if (clr_i) begin
      state_q <= '{default: SlotFreeSt};
      class_q <= '0;
      free_q  <= '1;
    end else begin
      if (do_alloc) begin
        state_q[cand_q] <= alloc_state;
        class_q[cand_q] <= alloc_class;
        free_q[cand_q]  <= 1'b0;
      end
      if (resv_take) begin
        free_q[cand_q] <= 1'b0;
      end
      if (claim_i) begin
        state_q[resv_slot_q] <= SlotHostFill;
        class_q[resv_slot_q] <= ClassWr;
      end
      if (do_move) begin
        state_q[slot] <= move_state;
      end
      if (do_free) begin
        state_q[slot] <= SlotFreeSt;
        free_q[slot]  <= 1'b1;
      end
    end
  end

  // Record the owner
  always_ff @(posedge clk_i) begin
    if (do_alloc) begin
      owner_q[cand_q] <= tag;
    end
    if (claim_i) begin
      owner_q[resv_slot_q] <= claim_tag_i;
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
      if (do_alloc) begin
        unique case (alloc_class)
          ClassRd: rd_count_q <= rd_count_q + 1'b1;
          default: fw_count_q <= fw_count_q + 1'b1;
        endcase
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

  for (genvar s = 0; s < Slots; s++) begin : g_out
    assign be_write_ok_o[s] = (state_q[s] == SlotMedia) && (class_q[s] == ClassRd);
    assign be_read_ok_o[s] = (state_q[s] == SlotMedia) && (class_q[s] == ClassWr);
    assign state_o[s] = state_q[s];
  end

  assign class_o = class_q;
  assign owner_o = owner_q;
  assign rd_count_o = rd_count_q;
  assign wr_count_o = wr_count_q;
  assign fw_count_o = fw_count_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Only free slots are allocated, so no slot has two owners
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_alloc |-> state_q[cand_q] == SlotFreeSt)
  else $error("slot %0d allocated while held", cand_q);

  // The free map matches the states, apart from the held slot
  for (genvar s = 0; s < Slots; s++) begin : g_map_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (free_q[s] || (resv_valid_q && resv_slot_q == SlotW'(s))) == (state_q[s] == SlotFreeSt));
  end

  // Every allocation and the held slot take a slot that is in the free map
  // in that cycle, so a candidate one cycle old is never taken twice
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_alloc |-> free_q[cand_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) resv_take |-> free_q[cand_q]);

  // A claim takes the held slot, which stays free of other operations
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_i |-> resv_valid_q && !clr_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resv_valid_q && (do_move || do_free) |-> slot != resv_slot_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resv_valid_q |-> 32'(wr_count_q) < Cfg.wr_slot_cap);

  // Class counts stay under the caps
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rd_count_q) <= Cfg.rd_slot_cap);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wr_count_q) <= Cfg.wr_slot_cap);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fw_count_q) <= Cfg.fw_slot_cap);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(rd_count_q) + 32'(wr_count_q) + 32'(fw_count_q) + 32'(resv_valid_q) + 32'($countones(
      free_q
  )) == Slots);

  // The media allocation client only allocates read slots
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid_i[ClientMediaAlloc] |-> op_code_i[ClientMediaAlloc] == OpAllocRd);
`endif

  // --------------------------------------------------------------------------
  // Ownership twins of the formal proof
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A held slot keeps its owner until it is freed
  for (genvar s = 0; s < Slots; s++) begin : g_owner_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[s] != SlotFreeSt && !clr_i |=> state_q[s] == SlotFreeSt || owner_q[s] == $past(
        owner_q[s]
    ));
  end

  // Only the owner tag frees a slot
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_free |-> tag == owner_q[slot])
  else $error("slot %0d freed by tag %0d, owner %0d", slot, tag, owner_q[slot]);

  // The slot held for port 0 stays FREE and is never allocated
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resv_valid_q |-> state_q[resv_slot_q] == SlotFreeSt);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_alloc |-> !(resv_valid_q && cand_q == resv_slot_q));
`endif

`ifdef FORMAL
  // Sum the free slots and map the free states
  logic [ClassCntW-1:0] formal_free_count;
  logic [Slots-1:0] formal_free_map;
  logic [Slots-1:0] formal_resv_map;
  logic [Slots-1:0] formal_class_ok;

  for (genvar s = 0; s < Slots; s++) begin : g_formal_map
    assign formal_free_map[s] = (state_q[s] == SlotFreeSt);
    assign formal_resv_map[s] = resv_valid_q && (resv_slot_q == SlotW'(s));
    assign formal_class_ok[s] = (class_q[s] != 2'd3);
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
      class_range : assert (&formal_class_ok);
    end
  end
`endif

endmodule

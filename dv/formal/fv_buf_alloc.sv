// Buffer slot ownership

module fv_buf_alloc
  import kh_pkg::*;
#(
    parameter int unsigned NumClients = 5,
    localparam kh_cfg_t Cfg = fv_pkg::fv_cfg(
        .num_tags(8),
        .admin_tags(2),
        .walkers(1),
        .walker_reserve(2)
    ),
    localparam int unsigned Slots = Cfg.slots,
    localparam int unsigned ClassCntW = $clog2(Slots + 1)
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             clr_i,
    input logic [NumClients-1:0]            op_valid_i,
    input logic [NumClients-1:0][      3:0] op_code_i,
    input logic [NumClients-1:0][SlotW-1:0] op_slot_i,
    input logic [NumClients-1:0][ TagW-1:0] op_tag_i,
    input logic [NumClients-1:0]            op_flag_i,
    input logic                             claim_i,
    input logic [      TagW-1:0]            claim_tag_i,
    input logic                             fw_owner_re_i,
    input logic [     SlotW-1:0]            fw_owner_slot_i
);

  localparam logic [3:0] OpAllocRd = 4'd1;
  localparam logic [3:0] OpAllocFw = 4'd2;
  localparam logic [3:0] OpFree = 4'd6;
  localparam logic [2:0] SlotFreeSt = 3'd0;
  localparam int unsigned ClientMediaAlloc = 4;

  logic [NumClients-1:0] op_ready;
  logic [NumClients-1:0] rsp_valid;
  logic rsp_ok;
  logic rsp_retry;
  logic [SlotW-1:0] rsp_slot;
  logic [Slots-1:0][2:0] state;
  logic [Slots-1:0][1:0] class_id;
  logic [TagW-1:0] fw_owner;
  logic [ClassCntW-1:0] rd_count;
  logic [ClassCntW-1:0] wr_count;
  logic [ClassCntW-1:0] fw_count;
  logic [Slots-1:0] be_write_ok;
  logic [Slots-1:0] be_read_ok;
  logic resv_valid;
  logic [SlotW-1:0] resv_slot;

  kh_buf_alloc #(
      .Cfg       (Cfg),
      .NumClients(NumClients)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .op_valid_i     (op_valid_i),
      .op_ready_o     (op_ready),
      .op_code_i      (op_code_i),
      .op_slot_i      (op_slot_i),
      .op_tag_i       (op_tag_i),
      .op_flag_i      (op_flag_i),
      .rsp_valid_o    (rsp_valid),
      .rsp_ok_o       (rsp_ok),
      .rsp_retry_o    (rsp_retry),
      .rsp_slot_o     (rsp_slot),
      .resv_valid_o   (resv_valid),
      .resv_slot_o    (resv_slot),
      .claim_i        (claim_i),
      .claim_tag_i    (claim_tag_i),
      .be_write_ok_o  (be_write_ok),
      .be_read_ok_o   (be_read_ok),
      .state_o        (state),
      .class_o        (class_id),
      .rd_count_o     (rd_count),
      .wr_count_o     (wr_count),
      .fw_count_o     (fw_count),
      .fw_owner_re_i  (fw_owner_re_i),
      .fw_owner_slot_i(fw_owner_slot_i),
      .fw_owner_o     (fw_owner)
  );

  logic init_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  // Clients name real slots, and the media client only allocates read slots
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      assume (32'(op_slot_i[c]) < Slots);
    end
    assume (32'(fw_owner_slot_i) < Slots);
    if (op_valid_i[ClientMediaAlloc]) assume (op_code_i[ClientMediaAlloc] == OpAllocRd);
  end

  // Port 0 claims only the slot held for it, and not during a clear
  always_comb begin
    if (claim_i) assume (resv_valid && !clr_i);
  end

  // Record the granted operation, which is answered in the next cycle
  logic [TagW-1:0] gnt_tag;
  logic [3:0] gnt_code;
  logic [SlotW-1:0] gnt_slot;
  logic [TagW-1:0] exe_tag_q;
  logic [3:0] exe_code_q;
  logic [SlotW-1:0] exe_slot_q;
  logic alloc;
  logic free;

  always_comb begin
    gnt_tag  = '0;
    gnt_code = '1;
    gnt_slot = '0;
    for (int c = 0; c < NumClients; c++) begin
      if (op_ready[c] && op_valid_i[c]) begin
        gnt_tag  = op_tag_i[c];
        gnt_code = op_code_i[c];
        gnt_slot = op_slot_i[c];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    exe_tag_q  <= gnt_tag;
    exe_code_q <= gnt_code;
    exe_slot_q <= gnt_slot;
  end

  assign alloc = (|rsp_valid) && rsp_ok && (exe_code_q == OpAllocRd || exe_code_q == OpAllocFw);
  assign free  = (|rsp_valid) && rsp_ok && (exe_code_q == OpFree);

  // Record the owner of each slot at its allocation or claim
  logic [Slots-1:0][TagW-1:0] owner_q;

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      owner_q[rsp_slot] <= exe_tag_q;
    end
    if (claim_i) begin
      owner_q[resv_slot] <= claim_tag_i;
    end
  end

  // Keep a firmware owner read with the state it was issued in
  logic fw_read_q;
  logic fw_read_used_q;
  logic [SlotW-1:0] fw_read_slot_q;

  always_ff @(posedge clk_i) begin
    fw_read_q <= fw_owner_re_i && rst_ni;
    fw_read_slot_q <= fw_owner_slot_i;
    fw_read_used_q <= (state[fw_owner_slot_i] != SlotFreeSt);
  end

  // Count the held slots of each class from the state table
  logic [ClassCntW-1:0] held_rd;
  logic [ClassCntW-1:0] held_wr;
  logic [ClassCntW-1:0] held_fw;

  always_comb begin
    held_rd = '0;
    held_wr = '0;
    held_fw = '0;
    for (int s = 0; s < Slots; s++) begin
      if (state[s] != SlotFreeSt) begin
        if (class_id[s] == 2'd0) held_rd = held_rd + 1'b1;
        else if (class_id[s] == 2'd1) held_wr = held_wr + 1'b1;
        else held_fw = held_fw + 1'b1;
      end
    end
  end

  // Both owner copies of the unit hold the recorded owner of every slot in use
  logic [Slots-1:0] owner_kept;

  for (genvar s = 0; s < Slots; s++) begin : g_owner
    assign owner_kept[s] = (state[s] == SlotFreeSt) ||
        (u_dut.u_owner_op.g_flops.mem_q[s] == owner_q[s] &&
         u_dut.u_owner_fw.g_flops.mem_q[s] == owner_q[s]);
  end

  always_comb begin
    if (rst_ni) begin
      // Allocate only a free slot that is not held for port 0
      alloc_free :
      assert (!alloc || (32'(rsp_slot) < Slots && state[rsp_slot] == SlotFreeSt &&
                                        !(resv_valid && rsp_slot == resv_slot)));

      // The held slot is a real slot that no command owns
      resv_free :
      assert (!resv_valid || (32'(resv_slot) < Slots && state[resv_slot] == SlotFreeSt));

      // A held slot keeps the owner it was allocated to
      owner_held : assert (&owner_kept);

      // The firmware readback of a slot in use shows its owner
      owner_read : assert (!(fw_read_q && fw_read_used_q) || fw_owner == owner_q[fw_read_slot_q]);

      // A free is carried out only for the tag the slot was allocated to
      free_owner :
      assert (!free || (state[exe_slot_q] != SlotFreeSt && exe_tag_q == owner_q[exe_slot_q]));

      // Class counts match the owned slots and stay under the caps, the slot
      // held for port 0 included in the write cap
      class_count :
      assert (rd_count == held_rd && wr_count == held_wr && fw_count == held_fw &&
                            32'(rd_count) <= Cfg.rd_slot_cap &&
                            32'(wr_count) + 32'(resv_valid) <= Cfg.wr_slot_cap &&
                            32'(fw_count) <= Cfg.fw_slot_cap);
    end
  end

  logic unused;
  assign unused = ^{be_write_ok, be_read_ok, rsp_retry};

endmodule

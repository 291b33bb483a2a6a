// Data buffer

module kh_buf
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type beat_t = kh_pkg::kh_beat_t,
    parameter type fill_t = kh_pkg::kh_slot_fill_t,
    parameter type chunk_rd_t = kh_pkg::kh_chunk_rd_t,
    parameter type slot_req_t = kh_pkg::kh_slot_req_t,
    parameter type slot_rsp_t = kh_pkg::kh_slot_rsp_t,
    parameter type bs_req_t = kh_pkg::bs_req_t,
    parameter type bs_rsp_t = kh_pkg::bs_rsp_t,
    parameter type evt_t = kh_pkg::kh_evt_t,
    parameter type rb_req_t = kh_pkg::kh_rb_req_t,
    parameter type rb_rsp_t = kh_pkg::kh_rb_rsp_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clr_i,
    output logic       busy_o,
    input  kh_pm_ctl_t pm_ctl_i,

    input logic [Cfg.num_tags-1:0] cancel_i,

    // Port 0 host write stream and filled slots
    input  beat_t wr_beat_i,
    input  logic  wr_beat_valid_i,
    output logic  wr_beat_ready_o,
    output fill_t fill_o,
    output logic  fill_valid_o,
    input  logic  fill_ready_i,
    output logic  fw_hold_o,
    output logic  p0_end_o,
    output logic  p0_end_fill_o,

    // Port 1 chunk reads and host read stream
    input  chunk_rd_t chunk_rd_i,
    input  logic      chunk_rd_valid_i,
    output logic      chunk_rd_ready_o,
    output beat_t     rd_beat_o,
    output logic      rd_beat_valid_o,
    input  logic      rd_beat_ready_i,

    // Slot operations from kh_media
    input  slot_req_t slot_req_i,
    input  logic      slot_req_valid_i,
    output logic      slot_req_ready_o,
    output slot_rsp_t slot_rsp_o,
    output logic      slot_rsp_valid_o,
    input  logic      slot_rsp_ready_i,

    // Back-end AXI4 slave
    input  bs_req_t bs_req_i,
    output bs_rsp_t bs_rsp_o,

    // Events
    output evt_t evt_o,
    output logic evt_valid_o,
    input  logic evt_ready_i,

    // Firmware window
    input  rb_req_t rb_req_i,
    output rb_rsp_t rb_rsp_o,
    output logic    irq_o
);

  localparam int unsigned SideW = 16;
  // The return queues sit in register files whose smallest macro has 32 words
  localparam int unsigned RetDepth = 32;
  localparam int unsigned NumTgt = Cfg.banks + 1;
  localparam int unsigned BeatIdxW = $clog2(BeatsPerSlot);
  localparam int unsigned CountW = $clog2(NumTgt + 1);
  localparam int unsigned NumClients = 5;
  localparam int unsigned ClassCntW = $clog2(Cfg.slots + 1);

  // Allocator clients and codes
  localparam int unsigned ClientHostWr = 0;
  localparam int unsigned ClientHostRd = 1;
  localparam int unsigned ClientMedia = 2;
  localparam int unsigned ClientFw = 3;
  localparam int unsigned ClientMediaAlloc = 4;
  localparam logic [3:0] OpAllocRd = 4'd1;
  localparam logic [3:0] OpSetReady = 4'd4;
  localparam logic [3:0] OpFree = 4'd6;

  // The drain changes nothing here, because the buffer only finishes
  // transfers that other units have already issued.
  logic unused_pm;
  assign unused_pm = ^pm_ctl_i;

  // --------------------------------------------------------------------------
  // Crossbar and banks
  // --------------------------------------------------------------------------

  logic [1:0] xw_valid;
  logic [1:0] xw_ready;
  logic [1:0] xw_null;
  logic [1:0] xw_meta;
  logic [1:0][SlotW-1:0] xw_slot;
  logic [1:0][BeatIdxW-1:0] xw_beat;
  logic [1:0][BeatW-1:0] xw_data;
  logic [1:0] xw_evt;
  logic [1:0][SideW-1:0] xw_side;
  logic [1:0] xw_gnt_evt;
  logic [1:0][SideW-1:0] xw_gnt_side;
  logic [1:0] xr_valid;
  logic [1:0] xr_ready;
  logic [1:0] xr_null;
  logic [1:0] xr_meta;
  logic [1:0][SlotW-1:0] xr_slot;
  logic [1:0][BeatIdxW-1:0] xr_beat;
  logic [1:0] xr_evt;
  logic [1:0][SideW-1:0] xr_side;
  logic [1:0] xr_gnt_evt;
  logic [1:0][SideW-1:0] xr_gnt_side;
  logic [1:0] ret_valid;
  logic [1:0] ret_ready;
  logic [1:0][BeatW-1:0] ret_data;
  logic [1:0][SideW-1:0] ret_side;
  logic [CountW-1:0] bank_sel;
  logic meta_sel;
  logic xbar_busy;

  kh_buf_xbar #(
      .Cfg     (Cfg),
      .SideW   (SideW),
      .RetDepth(RetDepth)
  ) u_xbar (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .wr_valid_i   (xw_valid),
      .wr_ready_o   (xw_ready),
      .wr_null_i    (xw_null),
      .wr_meta_i    (xw_meta),
      .wr_slot_i    (xw_slot),
      .wr_beat_i    (xw_beat),
      .wr_data_i    (xw_data),
      .wr_evt_i     (xw_evt),
      .wr_side_i    (xw_side),
      .wr_gnt_evt_o (xw_gnt_evt),
      .wr_gnt_side_o(xw_gnt_side),
      .rd_valid_i   (xr_valid),
      .rd_ready_o   (xr_ready),
      .rd_null_i    (xr_null),
      .rd_meta_i    (xr_meta),
      .rd_slot_i    (xr_slot),
      .rd_beat_i    (xr_beat),
      .rd_evt_i     (xr_evt),
      .rd_side_i    (xr_side),
      .rd_gnt_evt_o (xr_gnt_evt),
      .rd_gnt_side_o(xr_gnt_side),
      .ret_valid_o  (ret_valid),
      .ret_ready_i  (ret_ready),
      .ret_data_o   (ret_data),
      .ret_side_o   (ret_side),
      .bank_sel_o   (bank_sel),
      .meta_sel_o   (meta_sel),
      .busy_o       (xbar_busy)
  );

  // Port 0 and port 3 need no grant side band, port 3 no grant event
  logic unused_gnt;
  assign unused_gnt = ^{xw_gnt_side[0], xr_gnt_evt[1], xr_gnt_side};

  // --------------------------------------------------------------------------
  // Slot allocator
  // --------------------------------------------------------------------------

  logic [NumClients-1:0] op_valid;
  logic [NumClients-1:0] op_ready;
  logic [NumClients-1:0][3:0] op_code;
  logic [NumClients-1:0][SlotW-1:0] op_slot;
  logic [NumClients-1:0][TagW-1:0] op_tag;
  logic [NumClients-1:0] op_flag;
  logic [NumClients-1:0] rsp_valid;
  logic rsp_ok;
  logic [SlotW-1:0] rsp_slot;
  logic rsp_retry;
  logic resv_valid;
  logic [SlotW-1:0] resv_slot;
  logic claim;
  logic [TagW-1:0] claim_tag;
  logic [Cfg.slots-1:0] be_write_ok;
  logic [Cfg.slots-1:0] be_read_ok;
  logic [Cfg.slots-1:0][2:0] slot_state;
  logic [Cfg.slots-1:0][1:0] slot_class;
  logic owner_re;
  logic [SlotW-1:0] owner_slot;
  logic [TagW-1:0] slot_owner;
  logic [ClassCntW-1:0] rd_count;
  logic [ClassCntW-1:0] wr_count;
  logic [ClassCntW-1:0] fw_count;

  kh_buf_alloc #(
      .Cfg       (Cfg),
      .NumClients(NumClients)
  ) u_alloc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .op_valid_i     (op_valid),
      .op_ready_o     (op_ready),
      .op_code_i      (op_code),
      .op_slot_i      (op_slot),
      .op_tag_i       (op_tag),
      .op_flag_i      (op_flag),
      .rsp_valid_o    (rsp_valid),
      .rsp_ok_o       (rsp_ok),
      .rsp_slot_o     (rsp_slot),
      .rsp_retry_o    (rsp_retry),
      .resv_valid_o   (resv_valid),
      .resv_slot_o    (resv_slot),
      .claim_i        (claim),
      .claim_tag_i    (claim_tag),
      .be_write_ok_o  (be_write_ok),
      .be_read_ok_o   (be_read_ok),
      .state_o        (slot_state),
      .class_o        (slot_class),
      .rd_count_o     (rd_count),
      .wr_count_o     (wr_count),
      .fw_count_o     (fw_count),
      .fw_owner_re_i  (owner_re),
      .fw_owner_slot_i(owner_slot),
      .fw_owner_o     (slot_owner)
  );

  // --------------------------------------------------------------------------
  // Port 0: host writes
  // --------------------------------------------------------------------------

  logic p0_err_valid;
  logic p0_err_ready;
  logic [TagW-1:0] p0_err_tag;
  logic p0_payload;
  logic p0_fw_open;
  logic p0_busy;

  kh_buf_wport #(
      .Cfg   (Cfg),
      .beat_t(beat_t),
      .fill_t(fill_t),
      .SideW (SideW)
  ) u_wport (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .cancel_i    (cancel_i),
      .beat_i      (wr_beat_i),
      .beat_valid_i(wr_beat_valid_i),
      .beat_ready_o(wr_beat_ready_o),
      .fill_o      (fill_o),
      .fill_valid_o(fill_valid_o),
      .fill_ready_i(fill_ready_i),
      .req_valid_o (xw_valid[0]),
      .req_ready_i (xw_ready[0]),
      .req_null_o  (xw_null[0]),
      .req_meta_o  (xw_meta[0]),
      .req_slot_o  (xw_slot[0]),
      .req_beat_o  (xw_beat[0]),
      .req_data_o  (xw_data[0]),
      .req_evt_o   (xw_evt[0]),
      .req_side_o  (xw_side[0]),
      .gnt_evt_i   (xw_gnt_evt[0]),
      .op_valid_o  (op_valid[ClientHostWr]),
      .op_ready_i  (op_ready[ClientHostWr]),
      .op_code_o   (op_code[ClientHostWr]),
      .op_slot_o   (op_slot[ClientHostWr]),
      .op_tag_o    (op_tag[ClientHostWr]),
      .rsp_valid_i (rsp_valid[ClientHostWr]),
      .rsp_ok_i    (rsp_ok),
      .resv_valid_i(resv_valid),
      .resv_slot_i (resv_slot),
      .claim_o     (claim),
      .claim_tag_o (claim_tag),
      .err_valid_o (p0_err_valid),
      .err_ready_i (p0_err_ready),
      .err_tag_o   (p0_err_tag),
      .payload_o   (p0_payload),
      .fw_open_o   (p0_fw_open),
      .end_pop_o   (p0_end_o),
      .end_fill_o  (p0_end_fill_o),
      .busy_o      (p0_busy)
  );

  assign op_flag[ClientHostWr] = 1'b0;

  // --------------------------------------------------------------------------
  // Port 1: host reads
  // --------------------------------------------------------------------------

  logic p1_err_valid;
  logic p1_err_held;
  logic p1_err_ready;
  logic [TagW-1:0] p1_err_tag;
  logic p1_payload;
  logic p1_busy;
  chunk_rd_t chunk_rd;
  logic chunk_rd_valid;
  logic chunk_rd_ready;

  // Take chunk reads into a skid buffer, so the ready seen by kh_dmawr comes
  // from flops
  kh_skid #(
      .T(chunk_rd_t)
  ) u_chunk_rd_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (chunk_rd_valid_i),
      .in_ready_o (chunk_rd_ready_o),
      .in_data_i  (chunk_rd_i),
      .out_valid_o(chunk_rd_valid),
      .out_ready_i(chunk_rd_ready),
      .out_data_o (chunk_rd)
  );

  kh_buf_rport #(
      .Cfg       (Cfg),
      .beat_t    (beat_t),
      .chunk_rd_t(chunk_rd_t),
      .SideW     (SideW)
  ) u_rport (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
      .chunk_rd_i      (chunk_rd),
      .chunk_rd_valid_i(chunk_rd_valid),
      .chunk_rd_ready_o(chunk_rd_ready),
      .beat_o          (rd_beat_o),
      .beat_valid_o    (rd_beat_valid_o),
      .beat_ready_i    (rd_beat_ready_i),
      .req_valid_o     (xr_valid[0]),
      .req_ready_i     (xr_ready[0]),
      .req_meta_o      (xr_meta[0]),
      .req_slot_o      (xr_slot[0]),
      .req_beat_o      (xr_beat[0]),
      .req_evt_o       (xr_evt[0]),
      .req_side_o      (xr_side[0]),
      .gnt_evt_i       (xr_gnt_evt[0]),
      .ret_valid_i     (ret_valid[0]),
      .ret_ready_o     (ret_ready[0]),
      .ret_data_i      (ret_data[0]),
      .ret_side_i      (ret_side[0]),
      .op_valid_o      (op_valid[ClientHostRd]),
      .op_ready_i      (op_ready[ClientHostRd]),
      .op_code_o       (op_code[ClientHostRd]),
      .op_slot_o       (op_slot[ClientHostRd]),
      .op_tag_o        (op_tag[ClientHostRd]),
      .rsp_valid_i     (rsp_valid[ClientHostRd]),
      .rsp_ok_i        (rsp_ok),
      .err_valid_o     (p1_err_valid),
      .err_ready_i     (p1_err_ready),
      .err_tag_o       (p1_err_tag),
      .err_held_i      (p1_err_held),
      .payload_o       (p1_payload),
      .busy_o          (p1_busy)
  );

  assign xr_null[0] = 1'b0;
  assign op_flag[ClientHostRd] = 1'b0;

  // --------------------------------------------------------------------------
  // Ports 2 and 3: back end and firmware
  // --------------------------------------------------------------------------

  logic fw_wr_valid;
  logic fw_wr_ready;
  logic fw_rd_valid;
  logic fw_rd_ready;
  logic fw_meta;
  logic [SlotW-1:0] fw_slot;
  logic [BeatIdxW-1:0] fw_beat;
  logic [BeatW-1:0] fw_data;
  logic fw_wr_done;
  logic fw_rd_done;
  logic [BeatW-1:0] fw_rd_data;
  logic slverr;
  logic axi_busy;

  kh_buf_axi #(
      .Cfg     (Cfg),
      .bs_req_t(bs_req_t),
      .bs_rsp_t(bs_rsp_t),
      .SideW   (SideW)
  ) u_axi (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .bs_req_i     (bs_req_i),
      .bs_rsp_o     (bs_rsp_o),
      .be_write_ok_i(be_write_ok),
      .be_read_ok_i (be_read_ok),
      .wr_valid_o   (xw_valid[1]),
      .wr_ready_i   (xw_ready[1]),
      .wr_null_o    (xw_null[1]),
      .wr_meta_o    (xw_meta[1]),
      .wr_slot_o    (xw_slot[1]),
      .wr_beat_o    (xw_beat[1]),
      .wr_data_o    (xw_data[1]),
      .wr_evt_o     (xw_evt[1]),
      .wr_side_o    (xw_side[1]),
      .wr_gnt_evt_i (xw_gnt_evt[1]),
      .wr_gnt_side_i(xw_gnt_side[1]),
      .rd_valid_o   (xr_valid[1]),
      .rd_ready_i   (xr_ready[1]),
      .rd_null_o    (xr_null[1]),
      .rd_meta_o    (xr_meta[1]),
      .rd_slot_o    (xr_slot[1]),
      .rd_beat_o    (xr_beat[1]),
      .rd_evt_o     (xr_evt[1]),
      .rd_side_o    (xr_side[1]),
      .ret_valid_i  (ret_valid[1]),
      .ret_ready_o  (ret_ready[1]),
      .ret_data_i   (ret_data[1]),
      .ret_side_i   (ret_side[1]),
      .fw_wr_valid_i(fw_wr_valid),
      .fw_wr_ready_o(fw_wr_ready),
      .fw_meta_i    (fw_meta),
      .fw_slot_i    (fw_slot),
      .fw_beat_i    (fw_beat),
      .fw_data_i    (fw_data),
      .fw_wr_done_o (fw_wr_done),
      .fw_rd_valid_i(fw_rd_valid),
      .fw_rd_ready_o(fw_rd_ready),
      .fw_rd_done_o (fw_rd_done),
      .fw_rd_data_o (fw_rd_data),
      .slverr_o     (slverr),
      .busy_o       (axi_busy)
  );

  // --------------------------------------------------------------------------
  // Slot operations from kh_media
  // --------------------------------------------------------------------------

  // An allocation waits here while set-ready and free operations pass it,
  // because a status behind a stalled allocation may be what frees a slot.
  logic alloc_pend_q;
  logic [TagW-1:0] alloc_tag_q;
  logic alloc_walker_q;
  logic rsp_valid_q;
  logic [SlotW-1:0] rsp_slot_q;
  logic media_open_q;
  logic media_wait_q;
  logic media_ack_q;
  logic media_err_q;
  logic [TagW-1:0] media_err_tag_q;
  logic req_is_alloc;
  logic req_op;
  logic media_take;
  logic alloc_take;
  logic alloc_done;
  logic media_refused;
  logic media_err_ack;
  logic media_err_out;

  // Answer a set-ready or free in the cycle after it was carried out, and a
  // refused one only after its error event has been taken. kh_media reports
  // a command done only when it holds no unanswered operation, so kh_cmdctx
  // takes the error first.
  assign req_is_alloc = (slot_req_i.op == SlotAllocRead);
  assign alloc_take = slot_req_valid_i && req_is_alloc && !alloc_pend_q && !clr_i;
  assign req_op = slot_req_valid_i && !req_is_alloc && !media_open_q;
  assign media_take = req_op && op_ready[ClientMedia];
  assign media_refused = rsp_valid[ClientMedia] && !rsp_ok;

  assign op_valid[ClientMedia] = req_op;
  assign op_code[ClientMedia] = (slot_req_i.op == SlotSetReady) ? OpSetReady : OpFree;
  assign op_slot[ClientMedia] = slot_req_i.slot;
  assign op_tag[ClientMedia] = slot_req_i.tag;
  assign op_flag[ClientMedia] = 1'b0;

  // Offer the allocation in every cycle until it is answered, so that a slot
  // that a free opens reaches it before port 0 holds that slot. The
  // allocator drops the offer granted in the cycle of the answer.
  assign op_valid[ClientMediaAlloc] = alloc_pend_q && !rsp_valid_q;
  assign op_code[ClientMediaAlloc] = OpAllocRd;
  assign op_slot[ClientMediaAlloc] = '0;
  assign op_tag[ClientMediaAlloc] = alloc_tag_q;
  assign op_flag[ClientMediaAlloc] = alloc_walker_q;
  assign alloc_done = rsp_valid[ClientMediaAlloc] && rsp_ok;

  assign slot_req_ready_o = alloc_take || (media_ack_q && !clr_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_pend_q <= 1'b0;
      rsp_valid_q  <= 1'b0;
      media_open_q <= 1'b0;
      media_wait_q <= 1'b0;
      media_ack_q  <= 1'b0;
      media_err_q  <= 1'b0;
    end else if (clr_i) begin
      alloc_pend_q <= 1'b0;
      rsp_valid_q  <= 1'b0;
      media_open_q <= 1'b0;
      media_wait_q <= 1'b0;
      media_ack_q  <= 1'b0;
      media_err_q  <= 1'b0;
    end else begin
      media_wait_q <= media_take;
      media_ack_q  <= (rsp_valid[ClientMedia] && rsp_ok) || media_err_out;
      if (media_take) begin
        media_open_q <= 1'b1;
      end else if (media_ack_q) begin
        media_open_q <= 1'b0;
      end
      if (alloc_take) begin
        alloc_pend_q <= 1'b1;
      end else if (alloc_done) begin
        alloc_pend_q <= 1'b0;
      end
      if (alloc_done) begin
        rsp_valid_q <= 1'b1;
      end else if (slot_rsp_ready_i) begin
        rsp_valid_q <= 1'b0;
      end
      if (media_refused) begin
        media_err_q <= 1'b1;
      end else if (media_err_ack) begin
        media_err_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_take) begin
      alloc_tag_q    <= slot_req_i.tag;
      alloc_walker_q <= slot_req_i.has_walker;
    end
    if (alloc_done) begin
      rsp_slot_q <= rsp_slot;
    end
    if (media_take) begin
      media_err_tag_q <= slot_req_i.tag;
    end
  end

  assign slot_rsp_o.slot  = rsp_slot_q;
  assign slot_rsp_valid_o = rsp_valid_q;

  // --------------------------------------------------------------------------
  // Firmware window
  // --------------------------------------------------------------------------

  logic regs_busy;
  logic check_err;

  assign check_err = (p0_err_valid && p0_err_ready) || (p1_err_valid && p1_err_ready);

  kh_buf_regs #(
      .Cfg     (Cfg),
      .rb_req_t(rb_req_t),
      .rb_rsp_t(rb_rsp_t)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .rb_req_i     (rb_req_i),
      .rb_rsp_o     (rb_rsp_o),
      .irq_o        (irq_o),
      .op_valid_o   (op_valid[ClientFw]),
      .op_ready_i   (op_ready[ClientFw]),
      .op_code_o    (op_code[ClientFw]),
      .op_slot_o    (op_slot[ClientFw]),
      .op_tag_o     (op_tag[ClientFw]),
      .rsp_valid_i  (rsp_valid[ClientFw]),
      .rsp_ok_i     (rsp_ok),
      .rsp_retry_i  (rsp_retry),
      .rsp_slot_i   (rsp_slot),
      .state_i      (slot_state),
      .class_i      (slot_class),
      .owner_re_o   (owner_re),
      .owner_slot_o (owner_slot),
      .owner_i      (slot_owner),
      .rd_count_i   (rd_count),
      .wr_count_i   (wr_count),
      .fw_count_i   (fw_count),
      .fw_wr_valid_o(fw_wr_valid),
      .fw_wr_ready_i(fw_wr_ready),
      .fw_rd_valid_o(fw_rd_valid),
      .fw_rd_ready_i(fw_rd_ready),
      .fw_meta_o    (fw_meta),
      .fw_slot_o    (fw_slot),
      .fw_beat_o    (fw_beat),
      .fw_data_o    (fw_data),
      .fw_wr_done_i (fw_wr_done),
      .fw_rd_done_i (fw_rd_done),
      .fw_rd_data_i (fw_rd_data),
      .bank_sel_i   (bank_sel),
      .meta_sel_i   (meta_sel),
      .payload_wr_i (p0_payload),
      .payload_rd_i (p1_payload),
      .slverr_i     (slverr),
      .check_err_i  (check_err),
      .media_err_i  (media_err_q && media_err_ack),
      .busy_o       (regs_busy)
  );

  assign op_flag[ClientFw] = 1'b0;

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  // Report check failures as internal errors of the tag, port 0 first
  logic evt_valid_q;
  logic evt_p0_q;
  logic evt_p1_q;
  logic evt_media_q;
  evt_t evt_q;
  logic evt_load;

  assign evt_load = !evt_valid_q || evt_ready_i;
  assign p0_err_ready = evt_load && !clr_i;
  assign p1_err_ready = evt_load && !clr_i && !p0_err_valid;
  assign media_err_ack = evt_load && !clr_i && !p0_err_valid && !p1_err_valid && media_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_p0_q <= 1'b0;
      evt_p1_q <= 1'b0;
      evt_media_q <= 1'b0;
    end else if (clr_i) begin
      evt_valid_q <= 1'b0;
      evt_p0_q <= 1'b0;
      evt_p1_q <= 1'b0;
      evt_media_q <= 1'b0;
    end else if (evt_load) begin
      evt_valid_q <= p0_err_valid || p1_err_valid || media_err_q;
      evt_p0_q <= p0_err_valid;
      evt_p1_q <= !p0_err_valid && p1_err_valid;
      evt_media_q <= media_err_ack;
    end
  end

  assign p1_err_held = evt_valid_q && evt_p1_q;
  assign media_err_out = evt_valid_q && evt_ready_i && evt_media_q;

  // Hold the host done of a firmware chunk until its check error has been taken
  assign fw_hold_o = p0_fw_open || (evt_valid_q && evt_p0_q);

  always_ff @(posedge clk_i) begin
    if (evt_load && (p0_err_valid || p1_err_valid || media_err_q)) begin
      evt_q.kind <= EvError;
      evt_q.tag <= p0_err_valid ? p0_err_tag : (p1_err_valid ? p1_err_tag : media_err_tag_q);
      evt_q.status <= '{
          dnr: 1'b0,
          more: 1'b0,
          crd: 2'b00,
          sct: SctGeneric,
          sc: ScInternalError
      };
    end
  end

  assign evt_o = evt_q;
  assign evt_valid_o = evt_valid_q;

  assign busy_o = xbar_busy || p0_busy || p1_busy || axi_busy || regs_busy || alloc_pend_q || chunk_rd_valid ||
      rsp_valid_q || media_open_q || evt_valid_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Output handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    slot_rsp_valid_o && !slot_rsp_ready_i |=> slot_rsp_valid_o && $stable(
      slot_rsp_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(
      evt_o
  ));

  // Input handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    slot_req_valid_i && !slot_req_ready_o |=> slot_req_valid_i && $stable(
      slot_req_i
  ));

  // A new allocation waits for the previous answer
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_done |-> !rsp_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    rsp_valid[ClientMedia] |-> media_wait_q);

  // A set-ready or free is answered only after it was carried out, and a
  // refused one only after its error event has been taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    slot_req_valid_i && slot_req_ready_o && !req_is_alloc |-> media_ack_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    media_err_q || (evt_valid_q && evt_media_q && !evt_ready_i) |-> !media_ack_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    media_ack_q |-> slot_req_valid_i && !req_is_alloc);

  // The hold stays up from a firmware check error until kh_cmdctx takes it
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    p0_err_valid || (evt_valid_q && evt_p0_q) |-> fw_hold_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    rsp_valid[ClientMediaAlloc] |-> alloc_pend_q);
  // A port 1 chunk that failed its check reads nothing until its event has been taken
  logic sva_p1_open_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_p1_open_q <= 1'b0;
    end else if (clr_i) begin
      sva_p1_open_q <= 1'b0;
    end else if (p1_err_valid) begin
      sva_p1_open_q <= 1'b1;
    end else if (evt_valid_o && evt_ready_i && evt_p1_q) begin
      sva_p1_open_q <= 1'b0;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    xr_valid[0] |-> !p1_err_valid && !sva_p1_open_q);
`endif

endmodule

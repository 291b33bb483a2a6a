// Buffer firmware window

module kh_buf_regs
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type rb_req_t = kh_pkg::kh_rb_req_t,
    parameter type rb_rsp_t = kh_pkg::kh_rb_rsp_t,
    localparam int unsigned Slots = Cfg.slots,
    localparam int unsigned BeatIdxW = $clog2(kh_pkg::BeatsPerSlot),
    localparam int unsigned CountW = $clog2(Cfg.banks + 2),
    localparam int unsigned ClassCntW = $clog2(Slots + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    input  rb_req_t rb_req_i,
    output rb_rsp_t rb_rsp_o,
    output logic    irq_o,

    // Allocator client
    output logic             op_valid_o,
    input  logic             op_ready_i,
    output logic [      3:0] op_code_o,
    output logic [SlotW-1:0] op_slot_o,
    output logic [ TagW-1:0] op_tag_o,
    input  logic             rsp_valid_i,
    input  logic             rsp_ok_i,
    input  logic             rsp_retry_i,
    input  logic [SlotW-1:0] rsp_slot_i,

    // Slot table, owner read a cycle after its request
    input  logic [    Slots-1:0][2:0] state_i,
    input  logic [    Slots-1:0][1:0] class_i,
    output logic                      owner_re_o,
    output logic [    SlotW-1:0]      owner_slot_o,
    input  logic [     TagW-1:0]      owner_i,
    input  logic [ClassCntW-1:0]      rd_count_i,
    input  logic [ClassCntW-1:0]      wr_count_i,
    input  logic [ClassCntW-1:0]      fw_count_i,

    // Staging beats through the back-end ports
    output logic                fw_wr_valid_o,
    input  logic                fw_wr_ready_i,
    output logic                fw_rd_valid_o,
    input  logic                fw_rd_ready_i,
    output logic                fw_meta_o,
    output logic [   SlotW-1:0] fw_slot_o,
    output logic [BeatIdxW-1:0] fw_beat_o,
    output logic [   BeatW-1:0] fw_data_o,
    input  logic                fw_wr_done_i,
    input  logic                fw_rd_done_i,
    input  logic [   BeatW-1:0] fw_rd_data_i,

    // Activity and errors
    input logic [CountW-1:0] bank_sel_i,
    input logic              meta_sel_i,
    input logic              payload_wr_i,
    input logic              payload_rd_i,
    input logic              slverr_i,
    input logic              check_err_i,
    input logic              media_err_i,

    output logic busy_o
);

  // Register offsets
  localparam logic [11:0] RegEpoch = 12'h000;
  localparam logic [11:0] RegSlotOp = 12'h004;
  localparam logic [11:0] RegBeatOp = 12'h008;
  localparam logic [11:0] RegOpStatus = 12'h00c;
  localparam logic [11:0] RegClassCount = 12'h010;
  localparam logic [11:0] RegErrStatus = 12'h014;
  localparam logic [11:0] RegErrEnable = 12'h018;
  localparam logic [11:0] RegCntCtrl = 12'h01c;
  localparam logic [11:0] RegBankSel = 12'h020;
  localparam logic [11:0] RegMetaSel = 12'h024;
  localparam logic [11:0] RegPayloadWr = 12'h028;
  localparam logic [11:0] RegPayloadRd = 12'h02c;
  localparam logic [11:0] RegStageBase = 12'h040;
  localparam logic [11:0] RegSlotStateBase = 12'h200;

  localparam logic [3:0] OpAllocFw = 4'd2;
  localparam logic [3:0] OpFree = 4'd6;
  localparam logic [2:0] SlotFreeSt = 3'd0;
  localparam logic [2:0] SlotFwOwned = 3'd5;
  localparam int unsigned SlotIdxW = $clog2(Slots);
  localparam int unsigned StageWords = BeatW / 32;

  // Firmware operation in progress
  typedef enum logic [2:0] {
    FwIdle = 3'd0,
    FwAlloc = 3'd1,
    FwFree = 3'd2,
    FwRdIssue = 3'd3,
    FwRdWait = 3'd4,
    FwWrIssue = 3'd5,
    FwWrWait = 3'd6,
    FwOpWait = 3'd7
  } fw_state_e;

  fw_state_e fw_state_q;
  logic [7:0] epoch_q;
  logic [SlotW-1:0] op_slot_q;
  logic [TagW-1:0] op_tag_q;
  logic refused_q;
  logic stale_q;
  logic fw_meta_q;
  logic [BeatIdxW-1:0] fw_beat_q;
  logic [StageWords-1:0][31:0] stage_q;
  logic [2:0] err_status_q;
  logic [2:0] err_enable_q;
  logic [31:0] bank_cnt_q;
  logic [31:0] meta_cnt_q;
  logic [31:0] payload_wr_q;
  logic [31:0] payload_rd_q;
  logic [CountW-1:0] bank_sel_q;
  logic meta_sel_q;
  logic payload_wr_q1;
  logic payload_rd_q1;

  // --------------------------------------------------------------------------
  // Request decode
  // --------------------------------------------------------------------------

  logic req_take;
  logic wr_take;
  logic [11:0] addr;
  logic [31:0] wdata;

  assign rb_rsp_o.ready = !clr_i;
  assign req_take = rb_req_i.valid && !clr_i;
  assign wr_take = req_take && rb_req_i.write;
  assign addr = {rb_req_i.addr[11:2], 2'b00};
  assign wdata = rb_req_i.wdata;

  // Slot and beat commands
  logic slot_cmd;
  logic beat_cmd;
  logic cmd_stale;
  logic [1:0] slot_cmd_op;
  logic [SlotW-1:0] cmd_slot;
  logic [6:0] cmd_beat;
  logic cmd_meta;
  logic cmd_write;
  logic beat_legal;
  logic slot_legal;
  logic cmd_in_range;

  assign slot_cmd = wr_take && (addr == RegSlotOp);
  assign beat_cmd = wr_take && (addr == RegBeatOp);
  assign cmd_stale = (wdata[31:24] != epoch_q);
  assign slot_cmd_op = wdata[21:20];
  assign cmd_slot = slot_cmd ? wdata[6:0] : wdata[13:7];
  assign cmd_beat = wdata[6:0];
  assign cmd_meta = wdata[19];
  assign cmd_write = wdata[20];
  assign cmd_in_range = (32'(cmd_slot) < Slots);
  assign slot_legal = (slot_cmd_op == 2'd1) || ((slot_cmd_op == 2'd2) && cmd_in_range);
  assign beat_legal = cmd_in_range && (state_i[cmd_slot[SlotIdxW-1:0]] == SlotFwOwned) &&
      (!cmd_meta || (Cfg.pi_en && (cmd_beat < 7'(MetaBytesPerSlot / BeatBytes))));

  // --------------------------------------------------------------------------
  // Firmware operations
  // --------------------------------------------------------------------------

  logic start_ok;

  assign start_ok = (fw_state_q == FwIdle) && !cmd_stale &&
      ((slot_cmd && slot_legal) || (beat_cmd && beat_legal));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_state_q <= FwIdle;
      refused_q  <= 1'b0;
      stale_q    <= 1'b0;
    end else if (clr_i) begin
      fw_state_q <= FwIdle;
      refused_q  <= 1'b0;
      stale_q    <= 1'b0;
    end else begin
      if (slot_cmd || beat_cmd) begin
        refused_q <= !start_ok;
        stale_q   <= cmd_stale;
      end
      unique case (fw_state_q)
        FwIdle: begin
          if (start_ok && slot_cmd) begin
            fw_state_q <= (slot_cmd_op == 2'd1) ? FwAlloc : FwFree;
          end else if (start_ok) begin
            fw_state_q <= cmd_write ? FwWrIssue : FwRdIssue;
          end
        end
        FwAlloc, FwFree: begin
          if (op_ready_i) begin
            fw_state_q <= FwOpWait;
          end
        end
        // Offer again an allocation answered with a retry
        FwOpWait: begin
          if (rsp_valid_i && rsp_retry_i) begin
            fw_state_q <= FwAlloc;
          end else if (rsp_valid_i) begin
            fw_state_q <= FwIdle;
            refused_q  <= !rsp_ok_i;
          end
        end
        FwRdIssue: if (fw_rd_ready_i) fw_state_q <= FwRdWait;
        FwRdWait:  if (fw_rd_done_i) fw_state_q <= FwIdle;
        FwWrIssue: if (fw_wr_ready_i) fw_state_q <= FwWrWait;
        FwWrWait:  if (fw_wr_done_i) fw_state_q <= FwIdle;
      endcase
    end
  end

  // Latch the command
  always_ff @(posedge clk_i) begin
    if (start_ok) begin
      op_slot_q <= cmd_slot;
      op_tag_q  <= wdata[18:10];
      fw_meta_q <= cmd_meta;
      fw_beat_q <= cmd_meta ? BeatIdxW'(cmd_beat[0]) : cmd_beat;
    end else if ((fw_state_q == FwOpWait) && rsp_valid_i && rsp_ok_i && (op_code_o == OpAllocFw)) begin
      op_slot_q <= rsp_slot_i;
    end
  end

  logic alloc_cmd_q;

  // Remember which operation waits for its answer
  always_ff @(posedge clk_i) begin
    if (start_ok && slot_cmd) begin
      alloc_cmd_q <= (slot_cmd_op == 2'd1);
    end
  end

  assign op_valid_o = (fw_state_q == FwAlloc) || (fw_state_q == FwFree);
  assign op_code_o = alloc_cmd_q ? OpAllocFw : OpFree;
  assign op_slot_o = op_slot_q;
  assign op_tag_o = op_tag_q;

  assign fw_wr_valid_o = (fw_state_q == FwWrIssue);
  assign fw_rd_valid_o = (fw_state_q == FwRdIssue);
  assign fw_meta_o = fw_meta_q;
  assign fw_slot_o = op_slot_q;
  assign fw_beat_o = fw_beat_q;
  assign fw_data_o = stage_q;

  // Epoch counts clears and survives them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (clr_i) begin
      epoch_q <= epoch_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Staging register
  // --------------------------------------------------------------------------

  for (genvar w = 0; w < StageWords; w++) begin : g_stage
    logic word_wr;
    assign word_wr = wr_take && (addr == RegStageBase + 12'(4 * w)) && (fw_state_q == FwIdle);

    always_ff @(posedge clk_i) begin
      if (fw_rd_done_i && (fw_state_q == FwRdWait)) begin
        stage_q[w] <= fw_rd_data_i[32*w+:32];
      end else if (word_wr) begin
        for (int b = 0; b < 4; b++) begin
          if (rb_req_i.wstrb[b]) begin
            stage_q[w][8*b+:8] <= wdata[8*b+:8];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Counters and error flags
  // --------------------------------------------------------------------------

  logic cnt_clear;

  assign cnt_clear = wr_take && (addr == RegCntCtrl) && wdata[0];

  // Register the per-cycle counts before the adds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_sel_q    <= '0;
      meta_sel_q    <= 1'b0;
      payload_wr_q1 <= 1'b0;
      payload_rd_q1 <= 1'b0;
    end else begin
      bank_sel_q    <= bank_sel_i;
      meta_sel_q    <= meta_sel_i;
      payload_wr_q1 <= payload_wr_i;
      payload_rd_q1 <= payload_rd_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_cnt_q   <= '0;
      meta_cnt_q   <= '0;
      payload_wr_q <= '0;
      payload_rd_q <= '0;
    end else if (cnt_clear || clr_i) begin
      bank_cnt_q   <= '0;
      meta_cnt_q   <= '0;
      payload_wr_q <= '0;
      payload_rd_q <= '0;
    end else begin
      bank_cnt_q   <= bank_cnt_q + 32'(bank_sel_q);
      meta_cnt_q   <= meta_cnt_q + 32'(meta_sel_q);
      payload_wr_q <= payload_wr_q + 32'(payload_wr_q1);
      payload_rd_q <= payload_rd_q + 32'(payload_rd_q1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
      err_enable_q <= '0;
    end else if (clr_i) begin
      err_status_q <= '0;
    end else begin
      if (wr_take && (addr == RegErrStatus)) begin
        err_status_q <= (err_status_q & ~wdata[2:0]) | {media_err_i, check_err_i, slverr_i};
      end else begin
        err_status_q <= err_status_q | {media_err_i, check_err_i, slverr_i};
      end
      if (wr_take && (addr == RegErrEnable)) begin
        err_enable_q <= wdata[2:0];
      end
    end
  end

  assign irq_o = |(err_status_q & err_enable_q);

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  logic [31:0] rdata;
  logic rerr;
  logic [SlotW-1:0] state_slot;
  logic state_rd;
  logic [31:0] rdata_q;
  logic rerr_q;
  logic rvalid_q;
  logic owner_shown_q;

  // A slot number past the table reads as a FREE slot
  assign state_slot = addr[SlotW+1:2];
  assign state_rd = (addr[11:9] == RegSlotStateBase[11:9]) && (32'(state_slot) < Slots);
  assign owner_re_o = req_take && !rb_req_i.write && state_rd;
  assign owner_slot_o = state_slot;

  always_comb begin
    rdata = '0;
    rerr  = 1'b0;
    if (addr[11:9] == RegSlotStateBase[11:9]) begin
      if (state_rd) begin
        rdata[2:0] = state_i[state_slot[SlotIdxW-1:0]];
        rdata[5:4] = class_i[state_slot[SlotIdxW-1:0]];
      end
    end else if (addr[11:5] == RegStageBase[11:5]) begin
      rdata = stage_q[addr[4:2]];
    end else begin
      unique case (addr)
        RegEpoch: rdata[7:0] = epoch_q;
        RegSlotOp, RegBeatOp, RegCntCtrl: rdata = '0;
        RegOpStatus: begin
          rdata[0] = (fw_state_q != FwIdle);
          rdata[1] = refused_q;
          rdata[2] = stale_q;
          rdata[14:8] = op_slot_q;
        end
        RegClassCount: begin
          rdata[7:0]   = 8'(rd_count_i);
          rdata[15:8]  = 8'(wr_count_i);
          rdata[23:16] = 8'(fw_count_i);
        end
        RegErrStatus: rdata[2:0] = err_status_q;
        RegErrEnable: rdata[2:0] = err_enable_q;
        RegBankSel: rdata = bank_cnt_q;
        RegMetaSel: rdata = meta_cnt_q;
        RegPayloadWr: rdata = payload_wr_q;
        RegPayloadRd: rdata = payload_rd_q;
        default: rerr = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
      rdata_q <= '0;
      rerr_q <= 1'b0;
      owner_shown_q <= 1'b0;
    end else begin
      rvalid_q <= req_take;
      if (req_take) begin
        rdata_q <= rb_req_i.write ? '0 : rdata;
        rerr_q <= rerr;
        owner_shown_q <= owner_re_o && (state_i[state_slot[SlotIdxW-1:0]] != SlotFreeSt);
      end
    end
  end

  // Add the owner from the register file, which answers in this cycle. A
  // FREE slot shows owner 0, because its entry may never have been written.
  assign rb_rsp_o.rvalid = rvalid_q;
  assign rb_rsp_o.rdata = owner_shown_q ? (rdata_q | {7'd0, owner_i, 16'd0}) : rdata_q;
  assign rb_rsp_o.err = rerr_q;

  assign busy_o = (fw_state_q != FwIdle) || rvalid_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Beats touch firmware slots only
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fw_wr_valid_o || fw_rd_valid_o |-> state_i[op_slot_q[SlotIdxW-1:0]] == SlotFwOwned)
  else $error("firmware beat on slot %0d not owned by firmware", op_slot_q);

  // Completions arrive only for a waiting operation
  assert property (@(posedge clk_i) disable iff (!rst_ni) fw_wr_done_i |-> fw_state_q == FwWrWait);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fw_rd_done_i |-> fw_state_q == FwRdWait);

  // One answer per request, and allocator answers only for a waiting operation
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_take |=> rb_rsp_o.rvalid);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    rsp_valid_i |-> fw_state_q == FwOpWait);

  // An allocation is refused only at the firmware cap
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    rsp_valid_i && (op_code_o == OpAllocFw) && !rsp_ok_i && !rsp_retry_i |->
      32'(fw_count_i) >= Cfg.fw_slot_cap)
  else $error("firmware allocation refused with %0d firmware slots in use", fw_count_i);
`endif

endmodule

// Media chunk delivery and events

module kh_media_out
  import kh_pkg::*;
#(
    parameter type rd_chunk_t = kh_pkg::kh_rd_chunk_t,
    parameter type evt_t = kh_pkg::kh_evt_t,
    parameter int unsigned NumCtx = 32,
    parameter int unsigned Win = 8,
    parameter int unsigned NumTags = 512,
    localparam int unsigned CtxW = $clog2(NumCtx),
    localparam int unsigned WinW = $clog2(Win)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic drain_i,

    // Cancel bits by tag
    input logic [NumTags-1:0] cancel_i,

    // Context state
    input logic [NumCtx-1:0]                                    valid_i,
    input logic [NumCtx-1:0]                                    bound_i,
    input logic [NumCtx-1:0]                                    cxl_i,
    input logic [NumCtx-1:0][              WinW-1:0]            deliver_low_i,
    input logic [NumCtx-1:0]                                    dlv_more_i,
    input logic [NumCtx-1:0]                                    dlv_first_i,
    input logic [NumCtx-1:0][               Win-1:0][      1:0] win_st_i,
    input logic [NumCtx-1:0][               Win-1:0]            win_last_i,
    input logic [NumCtx-1:0][           WalkerW-1:0]            walker_i,
    input logic [NumCtx-1:0][              TagW-1:0]            tag_i,
    input logic [NumCtx-1:0]                                    err_pend_i,
    input logic [NumCtx-1:0]                                    c0_pend_i,
    input logic [NumCtx-1:0]                                    done_pend_i,
    input kh_status_t                                           err_status_i,

    // Writes of the window slots
    input logic                 slot_we_i,
    input logic [CtxW+WinW-1:0] slot_waddr_i,
    input logic [    SlotW-1:0] slot_wdata_i,

    // Ready chunks to the walkers
    output rd_chunk_t            rd_chunk_o,
    output logic                 rd_chunk_valid_o,
    input  logic                 rd_chunk_ready_i,
    input  logic [(1<<WalkerW)-1:0] rd_chunk_room_i,
    output logic                 dlv_load_o,
    output logic      [CtxW-1:0] dlv_ctx_o,
    output logic                 dlv_done_o,
    output logic      [CtxW-1:0] dlv_done_ctx_o,
    output logic                 dlv_done_last_o,
    output logic                 dlv_any_o,

    // Events to kh_cmdctx
    output evt_t            evt_o,
    output logic            evt_valid_o,
    input  logic            evt_ready_i,
    output logic            evt_load_o,
    output logic [CtxW-1:0] evt_ctx_o,
    output logic            evt_is_err_o,
    output logic            evt_is_c0_o
);

  localparam logic [1:0] WinReady = 2'd2;

  // Delivery to the walkers, in chunk order
  // --------------------------------------------------------------------------

  logic [NumCtx-1:0] dlv_cand;
  logic [NumCtx-1:0] dlv_gnt;
  logic [CtxW-1:0] dlv_ctx;
  logic dlv_load;
  logic dlv_done;
  logic dlv_valid_q;
  logic [CtxW-1:0] dlv_ctx_q;
  logic [WalkerW-1:0] dlv_walker_q;
  logic [TagW-1:0] dlv_tag_q;
  logic dlv_last_q;

  for (genvar c = 0; c < NumCtx; c++) begin : g_dlv_cand
    assign dlv_cand[c] = valid_i[c] && bound_i[c] && !cxl_i[c] && dlv_more_i[c] &&
        (win_st_i[c][deliver_low_i[c]] == WinReady) && rd_chunk_room_i[walker_i[c]];
  end

  kh_rr_arb #(
      .N(NumCtx)
  ) u_dlv_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (dlv_cand),
      .gnt_o    (dlv_gnt),
      .gnt_idx_o(dlv_ctx),
      .advance_i(dlv_load)
  );

  // Load only into an empty register, so the next pick sees the updated
  // window. The entry stays held until the walker takes the chunk.
  // The cancel bit of the picked tag is read directly because cxl_i follows
  // it only after the scan, and the walker of a cancelled command stops
  // taking chunks a few cycles after the cancel. Load nothing in a drain,
  // because every walker stops then. A chunk loaded in the cycle before is
  // still taken, since a stopping walker accepts its chunks until its drop
  // phase ends.
  assign dlv_load = !dlv_valid_q && (|dlv_cand) && !cancel_i[tag_i[dlv_ctx]] && !drain_i && !clr_i;
  assign dlv_done = dlv_valid_q && rd_chunk_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dlv_valid_q <= 1'b0;
    end else if (clr_i) begin
      dlv_valid_q <= 1'b0;
    end else if (dlv_load) begin
      dlv_valid_q <= 1'b1;
    end else if (rd_chunk_ready_i) begin
      dlv_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dlv_load) begin
      dlv_ctx_q <= dlv_ctx;
      dlv_walker_q <= walker_i[dlv_ctx];
      dlv_tag_q <= tag_i[dlv_ctx];
      dlv_last_q <= win_last_i[dlv_ctx][deliver_low_i[dlv_ctx]];
    end
  end

  // Next chunk to deliver per context, and the window slots
  // The tables are read when the chunk is loaded, and their data is taken
  // straight to the output in the first cycle and held after it. A context
  // that has delivered nothing yet reads as chunk 0. The write on delivery
  // always lands before the next load, which needs an empty register, and a
  // READY entry takes no slot write.
  logic [ChunkW-1:0] dlv_next_rdata;
  logic [ChunkW-1:0] dlv_chunk;
  logic [ChunkW-1:0] dlv_chunk_q;
  logic [SlotW-1:0] dlv_slot_rdata;
  logic [SlotW-1:0] dlv_slot;
  logic [SlotW-1:0] dlv_slot_q;
  logic dlv_fresh_q;
  logic dlv_first_q;

  assign dlv_chunk = !dlv_fresh_q ? dlv_chunk_q : (dlv_first_q ? '0 : dlv_next_rdata);
  assign dlv_slot  = dlv_fresh_q ? dlv_slot_rdata : dlv_slot_q;

  kh_rf_1r1w #(
      .Width(SlotW),
      .Depth(NumCtx * Win)
  ) u_slot_rf (
      .clk_i  (clk_i),
      .re_i   (dlv_load),
      .raddr_i({dlv_ctx, deliver_low_i[dlv_ctx]}),
      .rdata_o(dlv_slot_rdata),
      .we_i   (slot_we_i),
      .waddr_i(slot_waddr_i),
      .wdata_i(slot_wdata_i)
  );

  kh_rf_1r1w #(
      .Width(ChunkW),
      .Depth(NumCtx)
  ) u_deliver_rf (
      .clk_i  (clk_i),
      .re_i   (dlv_load),
      .raddr_i(dlv_ctx),
      .rdata_o(dlv_next_rdata),
      .we_i   (dlv_done),
      .waddr_i(dlv_ctx_q),
      .wdata_i(dlv_chunk + 1'b1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dlv_fresh_q <= 1'b0;
    end else if (clr_i) begin
      dlv_fresh_q <= 1'b0;
    end else begin
      dlv_fresh_q <= dlv_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dlv_load) begin
      dlv_first_q <= dlv_first_i[dlv_ctx];
    end
    if (dlv_fresh_q) begin
      dlv_chunk_q <= dlv_chunk;
      dlv_slot_q  <= dlv_slot;
    end
  end

  always_comb begin
    rd_chunk_o = '0;
    rd_chunk_o.walker = dlv_walker_q;
    rd_chunk_o.tag = dlv_tag_q;
    rd_chunk_o.chunk = dlv_chunk;
    rd_chunk_o.slot = dlv_slot;
    rd_chunk_o.last_chunk = dlv_last_q;
  end
  assign rd_chunk_valid_o = dlv_valid_q;

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  logic [NumCtx-1:0] evt_cand;
  logic [NumCtx-1:0] evt_gnt;
  logic [CtxW-1:0] evt_ctx;
  logic evt_load;
  logic evt_valid_q;
  evt_t evt_q;
  logic evt_is_err;
  logic evt_is_c0;

  assign evt_cand   = err_pend_i | c0_pend_i | done_pend_i;
  assign evt_load   = (!evt_valid_q || evt_ready_i) && (|evt_cand) && !clr_i;
  assign evt_is_err = err_pend_i[evt_ctx];
  assign evt_is_c0  = !evt_is_err && c0_pend_i[evt_ctx];

  kh_rr_arb #(
      .N(NumCtx)
  ) u_evt_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (evt_cand),
      .gnt_o    (evt_gnt),
      .gnt_idx_o(evt_ctx),
      .advance_i(evt_load)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
    end else if (clr_i) begin
      evt_valid_q <= 1'b0;
    end else if (evt_load) begin
      evt_valid_q <= 1'b1;
    end else if (evt_ready_i) begin
      evt_valid_q <= 1'b0;
    end
  end

  // Errors go out ahead of the done event of the same command
  // The error status is read from the context's table when the event is
  // loaded, taken to the output in the first cycle and held after it.
  logic evt_fresh_q;
  logic evt_err_q;
  kh_status_t evt_status;

  assign evt_status = !evt_fresh_q ? evt_q.status : (evt_err_q ? err_status_i : StatusOk);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_fresh_q <= 1'b0;
    end else if (clr_i) begin
      evt_fresh_q <= 1'b0;
    end else begin
      evt_fresh_q <= evt_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (evt_load) begin
      evt_q.tag <= tag_i[evt_ctx];
      evt_q.kind <= evt_is_err ? EvError : (evt_is_c0 ? EvChunk0Ready : EvMediaDone);
      evt_err_q <= evt_is_err;
    end
    if (evt_fresh_q) begin
      evt_q.status <= evt_status;
    end
  end

  always_comb begin
    evt_o = evt_q;
    evt_o.status = evt_status;
  end
  assign evt_valid_o = evt_valid_q;

  assign dlv_load_o = dlv_load;
  assign dlv_ctx_o = dlv_ctx;
  assign dlv_done_o = dlv_done;
  assign dlv_done_ctx_o = dlv_ctx_q;
  assign dlv_done_last_o = dlv_last_q;
  assign dlv_any_o = |dlv_cand;
  assign evt_load_o = evt_load;
  assign evt_ctx_o = evt_ctx;
  assign evt_is_err_o = evt_is_err;
  assign evt_is_c0_o = evt_is_c0;

  logic unused_gnt;
  assign unused_gnt = ^{dlv_gnt, evt_gnt};

`ifndef SYNTHESIS
  // Outputs hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    rd_chunk_valid_o && !rd_chunk_ready_i |=> rd_chunk_valid_o && $stable(
      rd_chunk_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(
      evt_o
  ));
`endif

endmodule

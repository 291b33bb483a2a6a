// Media slot operations toward the buffer

module kh_media_ops
  import kh_pkg::*;
#(
    parameter type slot_req_t = kh_pkg::kh_slot_req_t,
    parameter int unsigned NumSrc = 5,
    parameter int unsigned CtxW = 5,
    parameter int unsigned WinW = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Queued operations, the lowest source index first
    input  logic        [NumSrc-1:0]            want_i,
    output logic        [NumSrc-1:0]            gnt_o,
    input  kh_slot_op_e [NumSrc-1:0]            code_i,
    input  logic        [NumSrc-1:0][SlotW-1:0] slot_i,
    input  logic        [NumSrc-1:0][ TagW-1:0] tag_i,
    input  logic        [NumSrc-1:0][ CtxW-1:0] ctx_i,
    input  logic        [NumSrc-1:0][ WinW-1:0] entry_i,

    // One allocation at a time
    input  logic            alloc_any_i,
    input  logic [CtxW-1:0] alloc_ctx_i,
    input  logic [TagW-1:0] alloc_tag_i,
    input  logic            alloc_walker_i,
    output logic            alloc_load_o,
    output logic            alloc_out_o,
    output logic [CtxW-1:0] alloc_ctx_o,
    input  logic            rsp_take_i,

    // Channel to kh_buf
    output slot_req_t slot_req_o,
    output logic      slot_req_valid_o,
    input  logic      slot_req_ready_i,

    // A set-ready operation taken by kh_buf
    output logic            ready_done_o,
    output logic [CtxW-1:0] ready_ctx_o,
    output logic [WinW-1:0] ready_entry_o,

    output logic ops_open_o,
    output logic busy_o
);

  typedef struct packed {
    kh_slot_op_e      op;
    logic [SlotW-1:0] slot;
    logic [TagW-1:0]  tag;
    logic [CtxW-1:0]  ctx;
    logic [WinW-1:0]  entry;
  } op_t;

  // Pick one source for the op FIFO; a source that loses waits
  op_t  op_in;
  op_t  op_head;
  logic op_in_ready;
  logic op_head_valid;
  logic op_pop;

  always_comb begin
    gnt_o = '0;
    op_in = '{op: code_i[0], slot: slot_i[0], tag: tag_i[0], ctx: ctx_i[0], entry: entry_i[0]};
    for (int s = NumSrc - 1; s >= 0; s--) begin
      if (want_i[s]) begin
        gnt_o = '0;
        gnt_o[s] = op_in_ready;
        op_in = '{
            op: code_i[s],
            slot: slot_i[s],
            tag: tag_i[s],
            ctx: ctx_i[s],
            entry: entry_i[s]
        };
      end
    end
  end

  kh_fifo #(
      .T    (op_t),
      .Depth(4)
  ) u_op_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (|gnt_o),
      .in_ready_o (op_in_ready),
      .in_data_i  (op_in),
      .out_valid_o(op_head_valid),
      .out_ready_i(op_pop),
      .out_data_o (op_head),
      .count_o    ()
  );

  // Output register: queued operations first, then one allocation at a time
  logic req_valid_q;
  op_t req_q;
  logic req_walker_q;
  logic req_load;
  logic alloc_out_q;
  logic [CtxW-1:0] alloc_ctx_q;
  logic alloc_load;

  assign req_load = !req_valid_q || slot_req_ready_i;
  assign op_pop = req_load && op_head_valid && !clr_i;
  assign alloc_load = req_load && !op_head_valid && alloc_any_i && !alloc_out_q && !clr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      alloc_out_q <= 1'b0;
    end else if (clr_i) begin
      req_valid_q <= 1'b0;
      alloc_out_q <= 1'b0;
    end else begin
      if (req_load) req_valid_q <= op_head_valid || alloc_load;
      if (alloc_load) alloc_out_q <= 1'b1;
      else if (rsp_take_i) alloc_out_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_pop) begin
      req_q <= op_head;
      req_walker_q <= 1'b0;
    end else if (alloc_load) begin
      req_q <= '{op: SlotAllocRead, slot: '0, tag: alloc_tag_i, ctx: alloc_ctx_i, entry: '0};
      req_walker_q <= alloc_walker_i;
    end
    if (alloc_load) alloc_ctx_q <= alloc_ctx_i;
  end

  assign slot_req_valid_o = req_valid_q;
  assign slot_req_o.op = req_q.op;
  assign slot_req_o.slot = req_q.slot;
  assign slot_req_o.tag = req_q.tag;
  assign slot_req_o.has_walker = req_walker_q;

  assign alloc_load_o = alloc_load;
  assign alloc_out_o = alloc_out_q;
  assign alloc_ctx_o = alloc_ctx_q;

  assign ready_done_o = req_valid_q && slot_req_ready_i && (req_q.op == SlotSetReady);
  assign ready_ctx_o = req_q.ctx;
  assign ready_entry_o = req_q.entry;

  assign ops_open_o = op_head_valid || (req_valid_q && (req_q.op != SlotAllocRead));
  assign busy_o = req_valid_q || op_head_valid || alloc_out_q;

`ifndef SYNTHESIS
  // An answer comes only for an allocation in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_take_i |-> alloc_out_q);

  // The channel holds its operation until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    slot_req_valid_o && !slot_req_ready_i |=> slot_req_valid_o && $stable(
      slot_req_o
  ));
`endif

endmodule

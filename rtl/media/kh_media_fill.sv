// Media fill queue

module kh_media_fill
  import kh_pkg::*;
#(
    parameter type fill_t = kh_pkg::kh_slot_fill_t,
    parameter int unsigned NumCtx = 32,
    parameter int unsigned NumTags = 512,
    localparam int unsigned CtxW = $clog2(NumCtx)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic drain_i,

    input logic [NumTags-1:0] cancel_i,

    // Filled slots from kh_buf port 0
    input  fill_t fill_i,
    input  logic  fill_valid_i,
    output logic  fill_ready_o,

    // Context state
    input logic [NumTags-1:0]           map_valid_i,
    input logic [NumTags-1:0][CtxW-1:0] map_ctx_i,
    input logic [ NumCtx-1:0]           write_i,
    input logic [ NumCtx-1:0]           cxl_i,

    // Queue head: a request to build, or a slot to free
    output fill_t            head_o,
    output logic             head_valid_o,
    output logic [CtxW-1:0]  ctx_o,
    output logic             hit_o,
    output logic             cxl_o,
    output logic             issue_o,
    input  logic             issue_gnt_i,
    output logic             free_o,
    input  logic             free_gnt_i,

    // Fill leaving, issued or freed
    output logic             out_o
);

  // A fill whose job has not arrived yet goes to the back of the queue, so
  // fills of other commands pass it. In a drain every fill is freed at once,
  // because no job is taken and no new request is sent then. The queue takes
  // no new fill while its head may go round, freed or not, which keeps the
  // cancel vector and the drain off the fill ready.
  fill_t fill_head;
  logic fill_head_valid;
  logic fill_pop;
  logic fill_park;
  logic fill_rotate;
  logic fill_in_ready;
  logic [2:0] fill_count;
  logic [CtxW-1:0] fill_ctx;
  logic fill_hit;
  logic fill_cxl;
  logic fill_free;
  logic fill_issue;
  logic fill_fifo_push;
  fill_t fill_fifo_in;

  assign fill_ctx = map_ctx_i[fill_head.tag];
  assign fill_hit = map_valid_i[fill_head.tag] && write_i[fill_ctx];
  assign fill_cxl = cancel_i[fill_head.tag] || (fill_hit && cxl_i[fill_ctx]);
  assign fill_free = fill_cxl || drain_i;
  assign fill_issue = fill_head_valid && fill_hit && !fill_free;
  assign fill_park = fill_head_valid && !fill_hit && (fill_count > 3'd1);
  assign fill_rotate = fill_park && !fill_free && fill_in_ready;
  assign fill_pop = (fill_issue && issue_gnt_i) || free_gnt_i || fill_rotate;
  assign fill_fifo_push = fill_rotate || (fill_valid_i && fill_ready_o);
  assign fill_fifo_in = fill_rotate ? fill_head : fill_i;
  assign fill_ready_o = fill_in_ready && !fill_park;
  assign out_o = fill_pop && !fill_rotate;

  kh_fifo #(
      .T    (fill_t),
      .Depth(4)
  ) u_fill_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (fill_fifo_push),
      .in_ready_o (fill_in_ready),
      .in_data_i  (fill_fifo_in),
      .out_valid_o(fill_head_valid),
      .out_ready_i(fill_pop),
      .out_data_o (fill_head),
      .count_o    (fill_count)
  );

  assign head_o       = fill_head;
  assign head_valid_o = fill_head_valid;
  assign ctx_o        = fill_ctx;
  assign hit_o        = fill_hit;
  assign cxl_o        = fill_cxl;
  assign issue_o      = fill_issue;
  assign free_o       = fill_head_valid && fill_free;

`ifndef SYNTHESIS
  // A free is granted only for a head that asks for one
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_gnt_i |-> free_o);
`endif

endmodule

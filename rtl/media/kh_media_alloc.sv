// Media read slot allocation pick

module kh_media_alloc
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter int unsigned NumCtx = 32,
    localparam int unsigned CtxW = $clog2(NumCtx),
    localparam int unsigned SlotCntW = $clog2(Cfg.slots + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic drain_i,

    // Context state
    input logic [NumCtx-1:0]             valid_i,
    input logic [NumCtx-1:0]             read_i,
    input logic [NumCtx-1:0]             cxl_i,
    input logic [NumCtx-1:0]             bound_i,
    input logic [NumCtx-1:0][ChunkW-1:0] chunks_i,
    input logic [NumCtx-1:0][ChunkW-1:0] alloc_next_i,
    input logic [NumCtx-1:0][ChunkW-1:0] deliver_next_i,
    input logic [SlotCntW-1:0]           held_i,

    // Pick
    output logic            any_o,
    output logic [CtxW-1:0] ctx_o,
    input  logic            load_i
);

  localparam int unsigned Win = Cfg.rd_lookahead;
  localparam int unsigned OpenCap = Cfg.rd_slot_cap - Cfg.walker_reserve;

  // held_i counts the slots the chunker holds, so that a command without a
  // walker never asks for a slot the buffer would only grant inside the reserve
  logic [NumCtx-1:0] cand;
  logic [NumCtx-1:0] cand_bound;
  logic [NumCtx-1:0] req;
  logic [NumCtx-1:0] gnt;

  for (genvar c = 0; c < NumCtx; c++) begin : g_cand
    logic [ChunkW-1:0] ahead;
    assign ahead = alloc_next_i[c] - deliver_next_i[c];
    assign cand[c] = valid_i[c] && read_i[c] && !cxl_i[c] &&
        (alloc_next_i[c] < chunks_i[c]) && (32'(ahead) < Win) &&
        (bound_i[c] || (32'(held_i) < OpenCap));
    assign cand_bound[c] = cand[c] && bound_i[c];
  end

  // Commands with a walker first
  assign req   = drain_i ? '0 : ((|cand_bound) ? cand_bound : cand);
  assign any_o = |req;

  kh_rr_arb #(
      .N(NumCtx)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .gnt_o    (gnt),
      .gnt_idx_o(ctx_o),
      .advance_i(load_i)
  );

  logic unused_alloc;
  assign unused_alloc = clr_i ^ (^gnt);

`ifndef SYNTHESIS
  // The pick names a candidate
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> req[ctx_o]);
`endif

endmodule

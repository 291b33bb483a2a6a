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
    input logic [NumCtx-1:0]             more_i,
    input logic [NumCtx-1:0]             first_i,
    input logic [NumCtx-1:0]             room_i,
    input logic [SlotCntW-1:0]           held_i,

    // Slots on the way to kh_buf port 1, and write slots
    input  logic dlv_done_i,
    input  logic host_read_i,
    input  logic fill_take_i,
    input  logic wr_free_i,
    output logic busy_o,

    // Pick
    output logic            any_o,
    output logic [CtxW-1:0] ctx_o,
    input  logic            load_i
);

  localparam int unsigned OpenCap = Cfg.rd_slot_cap - Cfg.walker_reserve;
  localparam int unsigned CountW = SlotCntW + 2;

  // Read slots that kh_buf has taken for port 1 and not yet freed: two in the
  // skid, the chunk it reads and the one it has moved ahead
  localparam int unsigned HostReadSlack = 4;
  // Write slots that kh_media does not see: the slot held for port 0, the one
  // it fills and two in its fill queue
  localparam int unsigned FillSlack = 4;

  // Count the chunks delivered to walkers and not yet taken by port 1
  logic [SlotCntW-1:0] delivered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delivered_q <= '0;
    end else if (clr_i) begin
      delivered_q <= '0;
    end else if (dlv_done_i != host_read_i) begin
      delivered_q <= dlv_done_i ? delivered_q + 1'b1 : delivered_q - 1'b1;
    end
  end

  // Count the write slots that kh_media holds, from the fill to the free
  logic [SlotCntW-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (clr_i) begin
      written_q <= '0;
    end else if (fill_take_i != wr_free_i) begin
      written_q <= fill_take_i ? written_q + 1'b1 : written_q - 1'b1;
    end
  end

  // A command without a walker asks only for its chunk 0, and only while kh_buf
  // is sure to grant it at once: below the open limit of the read class, and
  // with a free slot beyond every slot that the read, write and firmware paths
  // may hold. A waiting allocation would hold the walker allocations behind it.
  logic [CountW-1:0] read_bound;
  logic [CountW-1:0] slot_bound;
  logic open_room;

  assign read_bound = CountW'(held_i) + CountW'(delivered_q) + CountW'(HostReadSlack);
  assign slot_bound = read_bound + CountW'(written_q) + CountW'(FillSlack) +
      CountW'(Cfg.fw_slot_cap);
  assign open_room = (32'(read_bound) < OpenCap) && (32'(slot_bound) < Cfg.slots);

  logic [NumCtx-1:0] cand;
  logic [NumCtx-1:0] cand_bound;
  logic [NumCtx-1:0] req;
  logic [NumCtx-1:0] gnt;

  for (genvar c = 0; c < NumCtx; c++) begin : g_cand
    assign cand[c] = valid_i[c] && read_i[c] && !cxl_i[c] && more_i[c] && room_i[c] &&
        (bound_i[c] || (first_i[c] && open_room));
    assign cand_bound[c] = cand[c] && bound_i[c];
  end

  // Commands with a walker first
  assign req   = drain_i ? '0 : ((|cand_bound) ? cand_bound : cand);
  assign any_o = |req;
  assign busy_o = (delivered_q != '0);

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

  // Every chunk read of port 1 follows its delivery, and every write free its fill
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    host_read_i && !dlv_done_i |-> delivered_q != '0)
  else $error("chunk read by port 1 without a delivered chunk");
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    wr_free_i && !fill_take_i |-> written_q != '0)
  else $error("write slot freed without a fill");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(delivered_q) + 32'(written_q) + 32'(held_i) <= Cfg.slots);

  // A Read without a walker allocates only its chunk 0
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i && !bound_i[ctx_o] |-> first_i[ctx_o])
  else $error("context %0d without a walker allocated past its chunk 0", ctx_o);
`endif

endmodule

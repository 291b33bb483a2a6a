// Command context RAM

module kh_cmdctx_ctx
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter int unsigned SetW = 8,
    parameter int unsigned WayW = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Write from the entry commit, never refused
    input logic            wr_i,
    input logic [TagW-1:0] wr_tag_i,
    input logic [QidW-1:0] wr_sqid_i,
    input logic [QidW-1:0] wr_cqid_i,
    input logic [CidW-1:0] wr_cid_i,
    input logic [     7:0] wr_opc_i,
    input logic            wr_tracked_i,
    input logic [SetW-1:0] wr_set_i,
    input logic [WayW-1:0] wr_way_i,

    // Read port for completions
    input  logic            cpl_req_i,
    input  logic [TagW-1:0] cpl_tag_i,
    output logic            cpl_gnt_o,
    output logic            cpl_rsp_o,

    // Read port for aborts
    input  logic            ab_req_i,
    input  logic [TagW-1:0] ab_tag_i,
    output logic            ab_gnt_o,
    output logic            ab_rsp_o,

    // Read data, valid in the cycle of a response
    output logic [QidW-1:0] rd_sqid_o,
    output logic [QidW-1:0] rd_cqid_o,
    output logic [CidW-1:0] rd_cid_o,
    output logic [     7:0] rd_opc_o,
    output logic            rd_tracked_o,
    output logic [SetW-1:0] rd_set_o,
    output logic [WayW-1:0] rd_way_o
);

  localparam int unsigned Depth = Cfg.num_tags;
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;

  typedef struct packed {
    logic [QidW-1:0] sqid;
    logic [QidW-1:0] cqid;
    logic [CidW-1:0] cid;
    logic [7:0]      opc;
    logic            tracked;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
  } ctx_t;

  localparam int unsigned CtxW = $bits(ctx_t);

  ctx_t            wdata;
  ctx_t            rdata;
  logic [CtxW-1:0] rdata_raw;
  logic            ram_en;
  logic [TagW-1:0] ram_addr;
  logic            cpl_rsp_q;
  logic            ab_rsp_q;

  // Share the read port: completion, then abort
  // The commit owns the write port. A read of the tag written in the same
  // cycle returns the old context, which neither reader can want: a completed
  // tag is not committed before it returns, and the abort treats a write of
  // its tag as a reuse.
  assign cpl_gnt_o = cpl_req_i;
  assign ab_gnt_o = ab_req_i && !cpl_req_i;
  assign ram_en = cpl_gnt_o || ab_gnt_o;
  assign ram_addr = cpl_req_i ? cpl_tag_i : ab_tag_i;

  assign wdata = '{
          sqid: wr_sqid_i,
          cqid: wr_cqid_i,
          cid: wr_cid_i,
          opc: wr_opc_i,
          tracked: wr_tracked_i,
          set: wr_set_i,
          way: wr_way_i
      };

  kh_rf_1r1w #(
      .Width(CtxW),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (ram_en),
      .raddr_i(AddrW'(ram_addr)),
      .rdata_o(rdata_raw),
      .we_i   (wr_i),
      .waddr_i(AddrW'(wr_tag_i)),
      .wdata_i(wdata)
  );

  // Mark which reader owns the data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_rsp_q <= 1'b0;
      ab_rsp_q  <= 1'b0;
    end else if (clr_i) begin
      cpl_rsp_q <= 1'b0;
      ab_rsp_q  <= 1'b0;
    end else begin
      cpl_rsp_q <= cpl_gnt_o;
      ab_rsp_q  <= ab_gnt_o;
    end
  end

  assign rdata        = ctx_t'(rdata_raw);
  assign cpl_rsp_o    = cpl_rsp_q;
  assign ab_rsp_o     = ab_rsp_q;
  assign rd_sqid_o    = rdata.sqid;
  assign rd_cqid_o    = rdata.cqid;
  assign rd_cid_o     = rdata.cid;
  assign rd_opc_o     = rdata.opc;
  assign rd_tracked_o = rdata.tracked;
  assign rd_set_o     = rdata.set;
  assign rd_way_o     = rdata.way;

`ifndef SYNTHESIS
  // One reader per response
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cpl_rsp_o && ab_rsp_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cpl_gnt_o && ab_gnt_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_i && cpl_gnt_o |-> wr_tag_i != cpl_tag_i);
`endif

endmodule

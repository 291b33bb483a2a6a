// Media firmware window

module kh_media_regs
  import kh_pkg::*;
#(
    parameter type rb_req_t = kh_pkg::kh_rb_req_t,
    parameter type rb_rsp_t = kh_pkg::kh_rb_rsp_t,
    parameter int unsigned CtxCntW = 6,
    parameter int unsigned SlotCntW = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    input  rb_req_t rb_req_i,
    output rb_rsp_t rb_rsp_o,
    output logic    irq_o,

    input logic [ CtxCntW-1:0] rd_ctx_i,
    input logic [ CtxCntW-1:0] other_ctx_i,
    input logic [SlotCntW-1:0] read_slots_i,
    input logic [        31:0] outstanding_i,
    input logic                req_issued_i,
    input logic                sts_taken_i,
    input logic                sts_error_i,
    input logic                stray_sts_i,
    input logic                stray_other_i
);

  localparam logic [11:0] RegCtxUse = 12'h000;
  localparam logic [11:0] RegReqCount = 12'h004;
  localparam logic [11:0] RegStsCount = 12'h008;
  localparam logic [11:0] RegErrCount = 12'h00c;
  localparam logic [11:0] RegStray = 12'h010;
  localparam logic [11:0] RegFlags = 12'h014;
  localparam logic [11:0] RegIrqEnable = 12'h018;
  localparam logic [11:0] RegOutstanding = 12'h01c;
  localparam logic [11:0] RegReadSlots = 12'h020;

  logic [31:0] req_cnt_q;
  logic [31:0] sts_cnt_q;
  logic [31:0] err_cnt_q;
  logic [15:0] stray_sts_q;
  logic [15:0] stray_other_q;
  logic [1:0] flags_q;
  logic [1:0] irq_en_q;
  logic req_take;
  logic [11:0] addr;

  assign rb_rsp_o.ready = !clr_i;
  assign req_take = rb_req_i.valid && !clr_i;
  assign addr = {rb_req_i.addr[11:2], 2'b00};

  // Every writable field is one byte or less, so the strobes are not needed
  logic unused_wstrb;
  assign unused_wstrb = ^rb_req_i.wstrb;

  // Count traffic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_cnt_q     <= '0;
      sts_cnt_q     <= '0;
      err_cnt_q     <= '0;
      stray_sts_q   <= '0;
      stray_other_q <= '0;
    end else if (clr_i) begin
      req_cnt_q     <= '0;
      sts_cnt_q     <= '0;
      err_cnt_q     <= '0;
      stray_sts_q   <= '0;
      stray_other_q <= '0;
    end else begin
      if (req_issued_i) req_cnt_q <= req_cnt_q + 1'b1;
      if (sts_taken_i) sts_cnt_q <= sts_cnt_q + 1'b1;
      if (sts_error_i) err_cnt_q <= err_cnt_q + 1'b1;
      if (stray_sts_i) stray_sts_q <= stray_sts_q + 1'b1;
      if (stray_other_i) stray_other_q <= stray_other_q + 1'b1;
    end
  end

  // Sticky flags and interrupt enables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q  <= '0;
      irq_en_q <= '0;
    end else if (clr_i) begin
      flags_q <= '0;
    end else begin
      if (req_take && rb_req_i.write && addr == RegFlags) begin
        flags_q <= (flags_q & ~rb_req_i.wdata[1:0]) | {sts_error_i, stray_sts_i || stray_other_i};
      end else begin
        flags_q <= flags_q | {sts_error_i, stray_sts_i || stray_other_i};
      end
      if (req_take && rb_req_i.write && addr == RegIrqEnable) begin
        irq_en_q <= rb_req_i.wdata[1:0];
      end
    end
  end

  assign irq_o = |(flags_q & irq_en_q);

  // Read data
  logic [31:0] rdata;
  logic rerr;
  logic rvalid_q;
  logic [31:0] rdata_q;
  logic rerr_q;

  always_comb begin
    rdata = '0;
    rerr  = 1'b0;
    unique case (addr)
      RegCtxUse: begin
        rdata[7:0]  = 8'(rd_ctx_i);
        rdata[15:8] = 8'(other_ctx_i);
      end
      RegReqCount: rdata = req_cnt_q;
      RegStsCount: rdata = sts_cnt_q;
      RegErrCount: rdata = err_cnt_q;
      RegStray: rdata = {stray_other_q, stray_sts_q};
      RegFlags: rdata[1:0] = flags_q;
      RegIrqEnable: rdata[1:0] = irq_en_q;
      RegOutstanding: rdata = outstanding_i;
      RegReadSlots: rdata[SlotCntW-1:0] = read_slots_i;
      default: rerr = 1'b1;
    endcase
    if (rb_req_i.write && (addr != RegFlags) && (addr != RegIrqEnable)) begin
      rerr = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
      rerr_q   <= 1'b0;
    end else begin
      rvalid_q <= req_take;
      if (req_take) begin
        rdata_q <= rb_req_i.write ? '0 : rdata;
        rerr_q  <= rerr;
      end
    end
  end

  assign rb_rsp_o.rvalid = rvalid_q;
  assign rb_rsp_o.rdata = rdata_q;
  assign rb_rsp_o.err = rerr_q;

`ifndef SYNTHESIS
  // One answer per request
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_take |=> rb_rsp_o.rvalid);
`endif

endmodule

// Queue pointer field, one register file copy per reader

module kh_regs_field #(
    parameter int unsigned NumQ = 129,
    parameter int unsigned Copies = 2,
    parameter int unsigned Width = 16,
    parameter int unsigned QidWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Write port, shared by every copy
    input logic                we_i,
    input logic [QidWidth-1:0] waddr_i,
    input logic [   Width-1:0] wdata_i,

    // Mark an entry unwritten, so that it reads as zero
    input logic                zero_i,
    input logic [QidWidth-1:0] zero_qid_i,

    // Read ports, data in the cycle after the read
    input  logic [Copies-1:0]               re_i,
    input  logic [Copies-1:0][QidWidth-1:0] raddr_i,
    output logic [Copies-1:0][   Width-1:0] rdata_o
);

  localparam int unsigned AddrWidth = (NumQ > 1) ? $clog2(NumQ) : 1;

  // Written since the last create, clear or reset
  logic [NumQ-1:0] ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_q <= '0;
    end else if (clr_i) begin
      ok_q <= '0;
    end else begin
      if (we_i) begin
        ok_q[waddr_i] <= 1'b1;
      end
      if (zero_i) begin
        ok_q[zero_qid_i] <= 1'b0;
      end
    end
  end

  for (genvar c = 0; c < Copies; c++) begin : g_copy
    logic                 in_range;
    logic [AddrWidth-1:0] raddr;
    logic                 ok_rd_q;
    logic [    Width-1:0] rf_rdata;

    // Clamp the address, an unknown queue reads as zero
    assign in_range = 32'(raddr_i[c]) < NumQ;
    assign raddr = in_range ? AddrWidth'(raddr_i[c]) : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ok_rd_q <= 1'b0;
      end else if (re_i[c]) begin
        ok_rd_q <= in_range && ok_q[raddr];
      end
    end

    kh_rf_1r1w #(
        .Width(Width),
        .Depth(NumQ)
    ) u_rf (
        .clk_i  (clk_i),
        .re_i   (re_i[c]),
        .raddr_i(raddr),
        .rdata_o(rf_rdata),
        .we_i   (we_i && !clr_i),
        .waddr_i(AddrWidth'(waddr_i)),
        .wdata_i(wdata_i)
    );

    assign rdata_o[c] = ok_rd_q ? rf_rdata : '0;
  end

`ifndef SYNTHESIS
  // Writes and marks name a real queue
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> 32'(waddr_i) < NumQ);
  assert property (@(posedge clk_i) disable iff (!rst_ni) zero_i |-> 32'(zero_qid_i) < NumQ);

  // Nothing is written in a clear
  assert property (@(posedge clk_i) disable iff (!rst_ni) clr_i |-> !we_i);
`endif

endmodule

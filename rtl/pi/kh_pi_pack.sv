// Qword packer

module kh_pi_pack #(
    parameter  int unsigned InMax = 5,
    parameter  int unsigned Cap   = 8,
    localparam int unsigned CntW  = $clog2(Cap + 1),
    localparam int unsigned InW   = $clog2(InMax + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clr_i,
    input  logic                   push_i,
    input  logic [  InW-1:0]       push_n_i,
    input  logic [InMax-1:0][63:0] push_data_i,
    input  logic                   pop_i,
    output logic [      3:0][63:0] out_data_o,
    output logic [ CntW-1:0]       cnt_o
);

  localparam int unsigned OutQw = 4;

  logic [ Cap-1:0][63:0] acc_q;
  logic [ Cap-1:0][63:0] acc_d;
  logic [ Cap-1:0]       acc_en;
  logic [CntW-1:0]       cnt_q;
  logic [CntW-1:0]       pop_n;
  logic [CntW-1:0]       base;

  // Remove up to four qwords from the front
  assign pop_n = pop_i ? ((cnt_q > CntW'(OutQw)) ? CntW'(OutQw) : cnt_q) : '0;
  assign base  = cnt_q - pop_n;

  // Shift and append
  always_comb begin
    for (int k = 0; k < Cap; k++) begin
      acc_d[k]  = acc_q[k];
      acc_en[k] = 1'b0;
      if (pop_i && (k + OutQw < Cap)) begin
        acc_d[k]  = acc_q[k+OutQw];
        acc_en[k] = 1'b1;
      end
      for (int j = 0; j < InMax; j++) begin
        if (push_i && (32'(j) < 32'(push_n_i)) && (32'(base) + 32'(j) == 32'(k))) begin
          acc_d[k]  = push_data_i[j];
          acc_en[k] = 1'b1;
        end
      end
    end
  end

  for (genvar k = 0; k < Cap; k++) begin : g_acc
    always_ff @(posedge clk_i) begin
      if (acc_en[k]) begin
        acc_q[k] <= acc_d[k];
      end
    end
  end

  // Count qwords
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else if (clr_i) begin
      cnt_q <= '0;
    end else if (pop_i || push_i) begin
      cnt_q <= base + (push_i ? CntW'(push_n_i) : '0);
    end
  end

  assign out_data_o = acc_q[OutQw-1:0];
  assign cnt_o = cnt_q;

`ifndef SYNTHESIS
  // No overflow
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> 32'(base) + 32'(push_n_i) <= Cap);
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_q <= CntW'(Cap));

  // No pop from an empty packer
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> cnt_q != '0);
`endif

endmodule

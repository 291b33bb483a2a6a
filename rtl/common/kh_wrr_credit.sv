// Weighted class credits

module kh_wrr_credit #(
    parameter int unsigned WeightW = 8,
    localparam int unsigned NumWeighted = 3,
    localparam int unsigned CreditW = WeightW + 1,
    localparam int unsigned PickW = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Weights of high, medium and low
    input logic [WeightW-1:0] hpw_i,
    input logic [WeightW-1:0] mpw_i,
    input logic [WeightW-1:0] lpw_i,

    // Per weighted class: can be served now, and has work that keeps its credit
    input logic [NumWeighted-1:0] ready_i,
    input logic [NumWeighted-1:0] pending_i,

    // Reload is allowed only while the urgent class has nothing ready
    input logic reload_en_i,
    input logic urgent_i,

    // A weighted class was served
    input logic take_i,

    output logic [NumWeighted-1:0] eligible_o,
    output logic                   any_o,
    output logic [      PickW-1:0] pick_o,
    output logic                   reload_o
);

  localparam int unsigned High = 0;
  localparam int unsigned Medium = 1;
  localparam int unsigned Low = 2;

  logic [NumWeighted-1:0][CreditW-1:0] credit_q;
  logic [NumWeighted-1:0][CreditW-1:0] credit_d;
  logic [NumWeighted-1:0]              has_credit;
  logic [      PickW-1:0]              pick_idx;

  // Find the classes with credit
  always_comb begin
    for (int unsigned c = 0; c < NumWeighted; c++) begin
      has_credit[c] = (credit_q[c] != '0);
    end
  end

  assign eligible_o = ready_i & has_credit;
  assign any_o = |eligible_o;

  // Pick high, then medium, then low
  // The pick is given as the class number of the SQ priority field, one above
  // the credit index.
  always_comb begin
    if (eligible_o[High]) begin
      pick_idx = PickW'(High);
    end else if (eligible_o[Medium]) begin
      pick_idx = PickW'(Medium);
    end else begin
      pick_idx = PickW'(Low);
    end
  end

  assign pick_o   = pick_idx + 1'b1;

  // Reload when no class with work has credit left
  // A class whose work is not yet ready keeps its credit, so no credit is lost
  // while its next request is being prepared.
  assign reload_o = reload_en_i && !urgent_i && (|ready_i) && !(|(pending_i & has_credit));

  // Update credits
  always_comb begin
    credit_d = credit_q;
    if (reload_o) begin
      credit_d[High]   = CreditW'(hpw_i) + 1'b1;
      credit_d[Medium] = CreditW'(mpw_i) + 1'b1;
      credit_d[Low]    = CreditW'(lpw_i) + 1'b1;
    end else if (take_i) begin
      credit_d[pick_idx] = credit_q[pick_idx] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (clr_i) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_d;
    end
  end

`ifndef SYNTHESIS
  // Only a class with credit is served
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> any_o && !reload_o);

  // Pending covers ready
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ready_i & ~pending_i) == '0);
`endif

endmodule

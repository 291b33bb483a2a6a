// Round-robin arbiter grant bound

module fv_rr_arb #(
    parameter int unsigned N = 5,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         advance_i
);

  logic [       N-1:0] gnt;
  logic [IdxWidth-1:0] gnt_idx;
  logic [IdxWidth-1:0] watch_q;
  logic [IdxWidth-1:0] passed_q;
  logic                init_q = 1'b1;

  kh_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .advance_i(advance_i)
  );

  // Start in reset
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  // Watch one requester, chosen freely and held
  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end

  always_comb begin
    assume (32'(watch_q) < N);
  end

  // Count the grants taken by others while the watched request waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else if (!req_i[watch_q] || (advance_i && gnt[watch_q])) begin
      passed_q <= '0;
    end else if (advance_i && (|gnt)) begin
      passed_q <= passed_q + 1'b1;
    end
  end

  // Grant within N - 1 grants to others
  always_comb begin
    if (rst_ni) begin
      grant_bound : assert (32'(passed_q) <= N - 1);
      grant_valid :
      assert ((gnt & ~req_i) == '0 && ((gnt & (gnt - 1'b1)) == '0) && ((|req_i) == (|gnt)));
    end
  end

endmodule

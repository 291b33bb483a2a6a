// Round-robin arbiter

module kh_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [       N-1:0] req_i,
    output logic [       N-1:0] gnt_o,
    output logic [IdxWidth-1:0] gnt_idx_o,
    input  logic                advance_i
);

  // The search runs over two copies of the requests. The low copy is masked to
  // the positions after the last grant, the high copy is not, so the lowest set
  // bit of the whole vector is the round-robin winner. A binary tree finds it
  // in log2 levels of 2:1 muxes.
  localparam int unsigned Leaves = 2 ** IdxWidth;
  localparam int unsigned Levels = IdxWidth + 1;
  localparam int unsigned SearchWidth = 2 * Leaves;
  localparam int unsigned TreeIdxWidth = IdxWidth + 1;

  logic [N-1:0] mask_q;
  logic [N-1:0] mask_d;
  logic [SearchWidth-1:0] search;
  logic any_gnt;
  logic [IdxWidth-1:0] win_idx;

  // Build search vector
  assign search = {Leaves'(req_i), Leaves'(req_i & mask_q)};

  // Find lowest set bit
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Nodes = SearchWidth >> level;
    logic [Nodes-1:0] valid;
    logic [Nodes-1:0][TreeIdxWidth-1:0] idx;

    if (level == 0) begin : g_leaf
      assign valid = search;
      for (genvar i = 0; i < Nodes; i++) begin : g_idx
        assign idx[i] = TreeIdxWidth'(i);
      end
    end else begin : g_node
      for (genvar i = 0; i < Nodes; i++) begin : g_pair
        assign valid[i] = g_level[level-1].valid[2*i] | g_level[level-1].valid[2*i+1];
        assign idx[i] = g_level[level-1].valid[2*i] ? g_level[level-1].idx[2*i] :
                                                      g_level[level-1].idx[2*i+1];
      end
    end
  end

  assign any_gnt   = g_level[Levels].valid[0];
  assign win_idx   = g_level[Levels].idx[0][IdxWidth-1:0];

  // Decode grant
  assign gnt_idx_o = any_gnt ? win_idx : '0;

  always_comb begin
    gnt_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_o[i] = any_gnt && (win_idx == IdxWidth'(i));
    end
  end

  // Move the mask past the winner. A prefix OR of the one-hot grant marks the
  // winner and every position above it, so one shift leaves those after it.
  localparam int unsigned PrefixLevels = (N > 1) ? $clog2(N) : 1;

  logic [PrefixLevels:0][N-1:0] prefix;

  assign prefix[0] = gnt_o;
  for (genvar level = 0; level < PrefixLevels; level++) begin : g_prefix
    assign prefix[level+1] = prefix[level] | (prefix[level] << (2 ** level));
  end

  always_comb begin
    mask_d = mask_q;
    if (advance_i && any_gnt) begin
      mask_d = prefix[PrefixLevels] << 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

`ifndef SYNTHESIS
  // Grant is one-hot and requested
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|req_i) |-> (|gnt_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|gnt_o) |-> gnt_o[gnt_idx_o]);

  // Masked winner is always ahead of an unmasked one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|(req_i & mask_q)) |-> (|(gnt_o & mask_q)));
`endif

  // --------------------------------------------------------------------------
  // Grant bound twin of the formal proof
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Count the grants taken by others while each request waits
  logic [N-1:0][IdxWidth:0] passed_q;
  logic [N-1:0] passed_over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req_i[i] || (advance_i && gnt_o[i])) begin
          passed_q[i] <= '0;
        end else if (advance_i && any_gnt) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_passed
    assign passed_over[i] = 32'(passed_q[i]) > N - 1;
  end

  // A waiting request is granted within N - 1 grants to others
  assert property (@(posedge clk_i) disable iff (!rst_ni) passed_over == '0);
`endif

endmodule

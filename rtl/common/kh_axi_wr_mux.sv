// Host AXI write multiplexer

module kh_axi_wr_mux #(
    parameter int unsigned NumClients = 2,
    parameter type req_t = kh_pkg::axi_wr_req_t,
    parameter type rsp_t = kh_pkg::axi_wr_rsp_t,
    parameter int unsigned CodeWidth = 1,
    parameter int unsigned OrderDepth = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  bus_master_en_i,
    input  req_t [NumClients-1:0] client_req_i,
    output rsp_t [NumClients-1:0] client_rsp_o,
    output req_t                  host_req_o,
    input  rsp_t                  host_rsp_i
);

  typedef type (host_req_o.aw) aw_t;
  typedef type (host_rsp_i.b) b_t;

  // The client code sits in the top bits of AWID
  localparam int unsigned IdWidth = $bits(host_req_o.aw.id);
  localparam int unsigned ClientWidth = (NumClients > 1) ? $clog2(NumClients) : 1;
  localparam int unsigned OrderCountWidth = $clog2(OrderDepth + 1);

  typedef logic [ClientWidth-1:0] client_idx_t;

  logic        [     NumClients-1:0] aw_req;
  logic        [     NumClients-1:0] aw_gnt;
  client_idx_t                       aw_gnt_idx;
  logic                              aw_free;
  logic                              aw_load;
  aw_t                               aw_next;
  logic                              aw_valid_q;
  aw_t                               aw_q;
  logic                              order_ready;
  logic                              order_valid;
  client_idx_t                       w_client;
  logic                              w_done;
  logic        [OrderCountWidth-1:0] order_count;
  logic        [      CodeWidth-1:0] b_code;
  logic                              b_port_ready;
  logic                              b_valid;
  logic                              b_ready;
  b_t                                b_beat;
  logic                              b_code_ok;

  // Arbitrate AW
  for (genvar c = 0; c < NumClients; c++) begin : g_aw_req
    assign aw_req[c] = client_req_i[c].aw_valid;
  end

  kh_rr_arb #(
      .N(NumClients)
  ) u_aw_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (aw_req),
      .gnt_o    (aw_gnt),
      .gnt_idx_o(aw_gnt_idx),
      .advance_i(aw_load)
  );

  // Load the output register
  // A grant also needs room in the order FIFO, which decides whose W beats
  // follow. No new AW is taken while bus mastering is off.
  assign aw_free = ~aw_valid_q | host_rsp_i.aw_ready;
  assign aw_load = aw_free & order_ready & bus_master_en_i & (|aw_req);

  always_comb begin
    aw_next = client_req_i[aw_gnt_idx].aw;
    aw_next.id[IdWidth-1-:CodeWidth] = CodeWidth'(aw_gnt_idx);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= aw_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_q <= aw_next;
    end
  end

  // Keep the order of granted bursts
  kh_fifo #(
      .T    (client_idx_t),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (aw_load),
      .in_ready_o (order_ready),
      .in_data_i  (aw_gnt_idx),
      .out_valid_o(order_valid),
      .out_ready_i(w_done),
      .out_data_o (w_client),
      .count_o    (order_count)
  );

  // Pass W of the oldest granted burst until WLAST
  assign w_done = host_req_o.w_valid & host_rsp_i.w_ready & host_req_o.w.last;

  // Register B at the port
  kh_skid #(
      .T(b_t)
  ) u_b_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (host_rsp_i.b_valid),
      .in_ready_o (b_port_ready),
      .in_data_i  (host_rsp_i.b),
      .out_valid_o(b_valid),
      .out_ready_i(b_ready),
      .out_data_o (b_beat)
  );

  // Route B by the client code
  assign b_code = b_beat.id[IdWidth-1-:CodeWidth];
  assign b_code_ok = (32'(b_code) < NumClients);
  assign b_ready = b_code_ok & client_req_i[b_code].b_ready;

  always_comb begin
    host_req_o          = '0;
    host_req_o.aw       = aw_q;
    host_req_o.aw_valid = aw_valid_q;
    host_req_o.w        = client_req_i[w_client].w;
    host_req_o.w_valid  = order_valid & client_req_i[w_client].w_valid;
    host_req_o.b_ready  = b_port_ready;
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_client_rsp
    always_comb begin
      client_rsp_o[c]          = '0;
      client_rsp_o[c].aw_ready = aw_load & aw_gnt[c];
      client_rsp_o[c].w_ready  = order_valid & (w_client == client_idx_t'(c)) & host_rsp_i.w_ready;
      client_rsp_o[c].b        = b_beat;
      client_rsp_o[c].b_valid  = b_valid & (b_code == CodeWidth'(c));
    end
  end

`ifndef SYNTHESIS
  // Parameters
  initial begin
    assert (NumClients >= 1 && NumClients <= 2 ** CodeWidth && CodeWidth < IdWidth)
    else $fatal(1, "kh_axi_wr_mux: clients do not fit the ID code");
  end

  // AW held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    host_req_o.aw_valid && !host_rsp_i.aw_ready |=> host_req_o.aw_valid && $stable(
      host_req_o.aw
  ));

  // W held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    host_req_o.w_valid && !host_rsp_i.w_ready |=> host_req_o.w_valid && $stable(
      host_req_o.w
  ));

  // No new AW while bus mastering is off
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bus_master_en_i |-> !aw_load);

  // W only behind a granted AW
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_req_o.w_valid |-> order_count != '0);

  // B returns only to a client
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    host_rsp_i.b_valid |-> 32'(host_rsp_i.b.id[IdWidth-1-:CodeWidth]) < NumClients);

  // Clients hold AW until taken
  for (genvar c = 0; c < NumClients; c++) begin : g_client_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      client_req_i[c].aw_valid && !client_rsp_o[c].aw_ready
      |=> client_req_i[c].aw_valid && $stable(
        client_req_i[c].aw
    ));
  end
`endif

endmodule

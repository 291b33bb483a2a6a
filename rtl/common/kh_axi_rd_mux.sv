// Host AXI read multiplexer

module kh_axi_rd_mux #(
    parameter int unsigned NumClients = 3,
    parameter type req_t = kh_pkg::axi_rd_req_t,
    parameter type rsp_t = kh_pkg::axi_rd_rsp_t,
    parameter int unsigned CodeWidth = 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  bus_master_en_i,
    input  req_t [NumClients-1:0] client_req_i,
    output rsp_t [NumClients-1:0] client_rsp_o,
    output req_t                  host_req_o,
    input  rsp_t                  host_rsp_i
);

  typedef type (host_req_o.ar) ar_t;
  typedef type (host_rsp_i.r) r_t;

  // The client code sits in the top bits of ARID
  localparam int unsigned IdWidth = $bits(host_req_o.ar.id);
  localparam int unsigned ClientWidth = (NumClients > 1) ? $clog2(NumClients) : 1;

  logic [ NumClients-1:0] ar_req;
  logic [ NumClients-1:0] ar_gnt;
  logic [ClientWidth-1:0] ar_gnt_idx;
  logic                   ar_free;
  logic                   ar_load;
  ar_t                    ar_next;
  logic                   ar_valid_q;
  ar_t                    ar_q;
  logic [  CodeWidth-1:0] r_code;
  logic                   r_port_ready;
  logic                   r_valid;
  logic                   r_ready;
  r_t                     r_beat;
  logic                   r_code_ok;

  // Arbitrate AR
  for (genvar c = 0; c < NumClients; c++) begin : g_ar_req
    assign ar_req[c] = client_req_i[c].ar_valid;
  end

  kh_rr_arb #(
      .N(NumClients)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ar_req),
      .gnt_o    (ar_gnt),
      .gnt_idx_o(ar_gnt_idx),
      .advance_i(ar_load)
  );

  // Load the output register
  // A new AR is taken only while bus mastering is enabled. One already in the
  // register stays valid until the host takes it.
  assign ar_free = ~ar_valid_q | host_rsp_i.ar_ready;
  assign ar_load = ar_free & bus_master_en_i & (|ar_req);

  always_comb begin
    ar_next = client_req_i[ar_gnt_idx].ar;
    ar_next.id[IdWidth-1-:CodeWidth] = CodeWidth'(ar_gnt_idx);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= ar_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_q <= ar_next;
    end
  end

  // Register R at the port
  kh_skid #(
      .T(r_t)
  ) u_r_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (host_rsp_i.r_valid),
      .in_ready_o (r_port_ready),
      .in_data_i  (host_rsp_i.r),
      .out_valid_o(r_valid),
      .out_ready_i(r_ready),
      .out_data_o (r_beat)
  );

  // Route R by the client code
  assign r_code = r_beat.id[IdWidth-1-:CodeWidth];
  assign r_code_ok = (32'(r_code) < NumClients);
  assign r_ready = r_code_ok & client_req_i[r_code].r_ready;

  always_comb begin
    host_req_o          = '0;
    host_req_o.ar       = ar_q;
    host_req_o.ar_valid = ar_valid_q;
    host_req_o.r_ready  = r_port_ready;
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_client_rsp
    always_comb begin
      client_rsp_o[c]          = '0;
      client_rsp_o[c].ar_ready = ar_load & ar_gnt[c];
      client_rsp_o[c].r        = r_beat;
      client_rsp_o[c].r_valid  = r_valid & (r_code == CodeWidth'(c));
    end
  end

`ifndef SYNTHESIS
  // Parameters
  initial begin
    assert (NumClients >= 1 && NumClients <= 2 ** CodeWidth && CodeWidth < IdWidth)
    else $fatal(1, "kh_axi_rd_mux: clients do not fit the ID code");
  end

  // AR held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    host_req_o.ar_valid && !host_rsp_i.ar_ready |=> host_req_o.ar_valid && $stable(
      host_req_o.ar
  ));

  // No new AR while bus mastering is off
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bus_master_en_i |-> !ar_load);

  // R returns only to a client
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    host_rsp_i.r_valid |-> 32'(host_rsp_i.r.id[IdWidth-1-:CodeWidth]) < NumClients);

  // Clients hold AR until taken
  for (genvar c = 0; c < NumClients; c++) begin : g_client_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      client_req_i[c].ar_valid && !client_rsp_o[c].ar_ready
      |=> client_req_i[c].ar_valid && $stable(
        client_req_i[c].ar
    ));
  end
`endif

endmodule

// Event register

module kh_cmdctx_event
  import kh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Event ports
    input  kh_evt_t [NumEvtSrc-1:0] evt_i,
    input  logic    [NumEvtSrc-1:0] evt_valid_i,
    output logic    [NumEvtSrc-1:0] evt_ready_o,

    // Registered event, released by its consumer
    output logic    ev_valid_o,
    output kh_evt_t ev_o,
    input  logic    ev_done_i
);

  localparam int unsigned SrcW = $clog2(NumEvtSrc);

  logic    [NumEvtSrc-1:0]                ev_gnt;
  logic    [     SrcW-1:0]                ev_gnt_idx;
  logic                                   ev_load;
  logic                                   ev_valid_q;
  kh_evt_t                                ev_q;

  // Pick the oldest waiting event
  // Events of one command can come from several sources, and the first error
  // is the first one taken at the ports, so the sources are served in arrival
  // order. An event waits in its port register while the pipeline is busy,
  // and a later one from another source must not pass it. Events that arrive
  // in one cycle go in source order.
  logic    [NumEvtSrc-1:0]                waiting_q;
  logic    [NumEvtSrc-1:0]                arriving;
  logic    [NumEvtSrc-1:0][NumEvtSrc-1:0] older_q;
  logic    [NumEvtSrc-1:0][NumEvtSrc-1:0] ahead;

  assign arriving = evt_valid_i & ~waiting_q;

  always_comb begin
    for (int unsigned a = 0; a < NumEvtSrc; a++) begin
      for (int unsigned b = 0; b < NumEvtSrc; b++) begin
        // Source a is ahead of source b
        if (a == b) begin
          ahead[a][b] = 1'b0;
        end else if (waiting_q[a] && waiting_q[b]) begin
          ahead[a][b] = older_q[a][b];
        end else begin
          ahead[a][b] = waiting_q[a] || (arriving[a] && arriving[b] && (a < b));
        end
      end
    end
    for (int unsigned b = 0; b < NumEvtSrc; b++) begin
      ev_gnt[b] = evt_valid_i[b];
      for (int unsigned a = 0; a < NumEvtSrc; a++) begin
        if (evt_valid_i[a] && ahead[a][b]) begin
          ev_gnt[b] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    ev_gnt_idx = '0;
    for (int unsigned b = 0; b < NumEvtSrc; b++) begin
      if (ev_gnt[b]) begin
        ev_gnt_idx = SrcW'(b);
      end
    end
  end

  // Remember the order of the waiting events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      older_q   <= '0;
    end else if (clr_i) begin
      waiting_q <= '0;
      older_q   <= '0;
    end else begin
      waiting_q <= evt_valid_i & ~evt_ready_o;
      for (int unsigned a = 0; a < NumEvtSrc; a++) begin
        for (int unsigned b = 0; b < NumEvtSrc; b++) begin
          if (arriving[a] || arriving[b]) begin
            older_q[a][b] <= ahead[a][b];
          end
        end
      end
    end
  end

  // Load the register when it is empty or its event is done
  assign ev_load = (!ev_valid_q || ev_done_i) && !clr_i;
  assign evt_ready_o = ev_gnt & {NumEvtSrc{ev_load}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q <= 1'b0;
    end else if (clr_i) begin
      ev_valid_q <= 1'b0;
    end else if (ev_load) begin
      ev_valid_q <= |evt_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_load && (|evt_valid_i)) begin
      ev_q <= evt_i[ev_gnt_idx];
    end
  end

  assign ev_valid_o = ev_valid_q;
  assign ev_o = ev_q;

`ifndef SYNTHESIS
  // Events are held by their sources until taken
  for (genvar s = 0; s < NumEvtSrc; s++) begin : g_evt_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      evt_valid_i[s] && !evt_ready_o[s] |=> evt_valid_i[s] && $stable(
        evt_i[s]
    ));
  end

  // One event source at a time, and no event passes an older one
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ev_gnt));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|evt_valid_i) |-> (|ev_gnt));
`endif

endmodule

// Write burst trackers

module kh_dmawr_trk
  import kh_pkg::*;
#(
    parameter int unsigned NumTrk = 16,
    parameter int unsigned NumIdx = MaxWrBursts,
    parameter int unsigned NburstW = 4,
    parameter type evt_t = kh_pkg::kh_evt_t,
    localparam int unsigned TrkW = $clog2(NumTrk)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clr_i,
    // Segment intake
    output logic                free_o,
    output logic [    TrkW-1:0] free_id_o,
    input  logic                seg_i,
    input  logic                seg_alloc_i,
    input  logic [    TrkW-1:0] seg_trk_i,
    input  logic [    TagW-1:0] seg_tag_i,
    input  logic [ NburstW-1:0] seg_nburst_i,
    input  logic                seg_end_i,
    // Bursts the planner drops
    input  logic                skip_i,
    input  logic [    TrkW-1:0] skip_trk_i,
    input  logic [ NburstW-1:0] skip_n_i,
    // Burst index pool
    output logic                idx_avail_o,
    output logic [WrBurstW-1:0] idx_o,
    input  logic                idx_take_i,
    input  logic [    TrkW-1:0] idx_trk_i,
    // Write responses
    input  logic                b_valid_i,
    input  logic [WrBurstW-1:0] b_idx_i,
    input  logic [         1:0] b_resp_i,
    // Events
    output evt_t                evt_o,
    output logic                evt_valid_o,
    input  logic                evt_ready_i,
    output logic                busy_o
);

  localparam int unsigned IdxW = (NumIdx > 1) ? $clog2(NumIdx) : 1;
  localparam int unsigned CountW = 10;

  logic [NumTrk-1:0]             trk_valid_q;
  logic [NumTrk-1:0][  TagW-1:0] trk_tag_q;
  logic [NumTrk-1:0][CountW-1:0] trk_count_q;
  logic [NumTrk-1:0]             trk_end_q;
  logic [NumTrk-1:0]             trk_err_pend_q;
  logic [NumTrk-1:0]             trk_err_sent_q;
  logic [NumIdx-1:0]             idx_busy_q;
  logic [NumIdx-1:0][  TrkW-1:0] burst_trk_q;
  logic [NumIdx-1:0]             idx_gnt;
  logic [  IdxW-1:0]             idx_pick;
  logic [  TrkW-1:0]             b_trk;
  logic                          b_err;
  logic [NumTrk-1:0]             done_req;
  logic [NumTrk-1:0]             err_req;
  logic [NumTrk-1:0]             unused_done_gnt;
  logic [NumTrk-1:0]             unused_err_gnt;
  logic [  TrkW-1:0]             done_idx;
  logic [  TrkW-1:0]             err_idx;
  logic                          evt_free;
  logic                          evt_load;
  logic                          evt_is_err;
  logic [  TrkW-1:0]             evt_trk;
  logic                          evt_valid_q;
  evt_t                          evt_q;

  // Find a free tracker
  always_comb begin
    free_o    = 1'b0;
    free_id_o = '0;
    for (int t = NumTrk - 1; t >= 0; t--) begin
      if (!trk_valid_q[t]) begin
        free_o    = 1'b1;
        free_id_o = TrkW'(t);
      end
    end
  end

  // Hand out burst indices in turn
  kh_rr_arb #(
      .N(NumIdx)
  ) u_idx_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (~idx_busy_q),
      .gnt_o    (idx_gnt),
      .gnt_idx_o(idx_pick),
      .advance_i(idx_take_i)
  );

  assign idx_avail_o = |idx_gnt;
  assign idx_o = WrBurstW'(idx_pick);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_busy_q <= '0;
    end else if (clr_i) begin
      idx_busy_q <= '0;
    end else begin
      for (int i = 0; i < NumIdx; i++) begin
        if (idx_take_i && (idx_o == WrBurstW'(i))) begin
          idx_busy_q[i] <= 1'b1;
        end else if (b_valid_i && (b_idx_i == WrBurstW'(i))) begin
          idx_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  // Map each burst to its tracker
  always_ff @(posedge clk_i) begin
    if (idx_take_i) begin
      burst_trk_q[idx_pick] <= idx_trk_i;
    end
  end

  assign b_trk = burst_trk_q[IdxW'(b_idx_i)];
  logic unused_resp;

  // Treat SLVERR and DECERR alike
  assign b_err = b_resp_i[1];
  assign unused_resp = b_resp_i[0];

  // Pick the next event, errors first
  for (genvar t = 0; t < NumTrk; t++) begin : g_req
    assign err_req[t] = trk_err_pend_q[t];
    assign done_req[t] = trk_valid_q[t] && trk_end_q[t] && (trk_count_q[t] == '0) &&
        !trk_err_pend_q[t];
  end

  kh_rr_arb #(
      .N(NumTrk)
  ) u_err_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (err_req),
      .gnt_o    (unused_err_gnt),
      .gnt_idx_o(err_idx),
      .advance_i(evt_load && evt_is_err)
  );

  kh_rr_arb #(
      .N(NumTrk)
  ) u_done_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (done_req),
      .gnt_o    (unused_done_gnt),
      .gnt_idx_o(done_idx),
      .advance_i(evt_load && !evt_is_err)
  );

  assign evt_free = !evt_valid_q || evt_ready_i;
  assign evt_is_err = |err_req;
  assign evt_load = evt_free && ((|err_req) || (|done_req));
  assign evt_trk = evt_is_err ? err_idx : done_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
    end else if (clr_i) begin
      evt_valid_q <= 1'b0;
    end else if (evt_free) begin
      evt_valid_q <= evt_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (evt_load) begin
      evt_q.kind   <= evt_is_err ? EvError : EvHostDone;
      evt_q.tag    <= trk_tag_q[evt_trk];
      evt_q.status <= StatusOk;
      if (evt_is_err) begin
        evt_q.status.sct <= SctGeneric;
        evt_q.status.sc  <= ScDataXferError;
      end
    end
  end

  assign evt_o = evt_q;
  assign evt_valid_o = evt_valid_q;

  // Tracker state
  for (genvar t = 0; t < NumTrk; t++) begin : g_trk
    logic seg_hit;
    logic skip_hit;
    logic b_hit;
    logic [CountW-1:0] base;

    assign seg_hit  = seg_i && (seg_trk_i == TrkW'(t));
    assign skip_hit = skip_i && (skip_trk_i == TrkW'(t));
    assign b_hit    = b_valid_i && (b_trk == TrkW'(t));
    assign base     = (seg_hit && seg_alloc_i) ? '0 : trk_count_q[t];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        trk_valid_q[t]    <= 1'b0;
        trk_count_q[t]    <= '0;
        trk_end_q[t]      <= 1'b0;
        trk_err_pend_q[t] <= 1'b0;
        trk_err_sent_q[t] <= 1'b0;
      end else if (clr_i) begin
        trk_valid_q[t]    <= 1'b0;
        trk_count_q[t]    <= '0;
        trk_end_q[t]      <= 1'b0;
        trk_err_pend_q[t] <= 1'b0;
        trk_err_sent_q[t] <= 1'b0;
      end else begin
        if (seg_hit || skip_hit || b_hit) begin
          trk_count_q[t] <= base + (seg_hit ? CountW'(seg_nburst_i) : '0) -
              (skip_hit ? CountW'(skip_n_i) : '0) - CountW'(b_hit);
        end
        if (seg_hit && seg_alloc_i) begin
          trk_valid_q[t]    <= 1'b1;
          trk_end_q[t]      <= seg_end_i;
          trk_err_pend_q[t] <= 1'b0;
          trk_err_sent_q[t] <= 1'b0;
        end else begin
          if (seg_hit && seg_end_i) begin
            trk_end_q[t] <= 1'b1;
          end
          if (evt_load && !evt_is_err && (done_idx == TrkW'(t))) begin
            trk_valid_q[t] <= 1'b0;
          end
          if (evt_load && evt_is_err && (err_idx == TrkW'(t))) begin
            trk_err_pend_q[t] <= 1'b0;
          end else if (b_hit && b_err && !trk_err_sent_q[t]) begin
            trk_err_pend_q[t] <= 1'b1;
            trk_err_sent_q[t] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (seg_hit && seg_alloc_i) begin
        trk_tag_q[t] <= seg_tag_i;
      end
    end
  end

  assign busy_o = (|trk_valid_q) || (|idx_busy_q) || evt_valid_q;

`ifndef SYNTHESIS
  // A new tracker is free, an old one is live
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_i && seg_alloc_i |-> !trk_valid_q[seg_trk_i]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_i && !seg_alloc_i |-> trk_valid_q[seg_trk_i] && !trk_end_q[seg_trk_i]);

  // Bursts are counted before they are dropped or answered
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skip_i |-> trk_valid_q[skip_trk_i] && (trk_count_q[skip_trk_i] >= CountW'(skip_n_i)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_i |-> (32'(b_idx_i) < NumIdx) && idx_busy_q[IdxW'(b_idx_i)] && trk_valid_q[b_trk] && (trk_count_q[b_trk] != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idx_take_i |-> !idx_busy_q[idx_pick] && trk_valid_q[idx_trk_i]);

  // Done only after the end mark with nothing outstanding
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_load && !evt_is_err |-> trk_end_q[done_idx] && (trk_count_q[done_idx] == '0));

  // One error per command
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_load && evt_is_err |=> !trk_err_pend_q[$past(
      err_idx
  )]);

  // Event held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(
      evt_o
  ));
`endif

  // --------------------------------------------------------------------------
  // Ordering twin of the formal proof
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Count the issued bursts of each tracker that have no write response yet
  logic [NumTrk-1:0][IdxW:0] flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else if (clr_i) begin
      flight_q <= '0;
    end else begin
      for (int t = 0; t < NumTrk; t++) begin
        flight_q[t] <= flight_q[t] + (IdxW + 1)'(idx_take_i && idx_trk_i == TrkW'(t)) -
            (IdxW + 1)'(b_valid_i && b_trk == TrkW'(t));
      end
    end
  end

  // Host done only when every issued burst of the command has its response
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_load && !evt_is_err |-> flight_q[done_idx] == '0);
`endif

endmodule

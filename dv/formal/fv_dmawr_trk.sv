// Write response ordering before host done

module fv_dmawr_trk
  import kh_pkg::*;
#(
    parameter int unsigned NumTrk = 2,
    parameter int unsigned NumIdx = 2,
    parameter int unsigned NburstW = 2,
    localparam int unsigned TrkW = $clog2(NumTrk),
    localparam int unsigned NumCmd = 2,
    localparam int unsigned CmdW = $clog2(NumCmd),
    localparam int unsigned PlanW = 3,
    localparam int unsigned FlightW = $clog2(NumIdx + 1)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                clr_i,
    input logic                seg_i,
    input logic                seg_alloc_i,
    input logic [    TrkW-1:0] seg_trk_i,
    input logic [    TagW-1:0] seg_tag_i,
    input logic [ NburstW-1:0] seg_nburst_i,
    input logic                seg_end_i,
    input logic                skip_i,
    input logic [    TrkW-1:0] skip_trk_i,
    input logic [ NburstW-1:0] skip_n_i,
    input logic                idx_take_i,
    input logic [    TrkW-1:0] idx_trk_i,
    input logic                b_valid_i,
    input logic [WrBurstW-1:0] b_idx_i,
    input logic [         1:0] b_resp_i,
    input logic                evt_ready_i
);

  logic                   free;
  logic    [    TrkW-1:0] free_id;
  logic                   idx_avail;
  logic    [WrBurstW-1:0] idx;
  kh_evt_t                evt;
  logic                   evt_valid;
  logic                   busy;

  kh_dmawr_trk #(
      .NumTrk (NumTrk),
      .NumIdx (NumIdx),
      .NburstW(NburstW)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .free_o      (free),
      .free_id_o   (free_id),
      .seg_i       (seg_i),
      .seg_alloc_i (seg_alloc_i),
      .seg_trk_i   (seg_trk_i),
      .seg_tag_i   (seg_tag_i),
      .seg_nburst_i(seg_nburst_i),
      .seg_end_i   (seg_end_i),
      .skip_i      (skip_i),
      .skip_trk_i  (skip_trk_i),
      .skip_n_i    (skip_n_i),
      .idx_avail_o (idx_avail),
      .idx_o       (idx),
      .idx_take_i  (idx_take_i),
      .idx_trk_i   (idx_trk_i),
      .b_valid_i   (b_valid_i),
      .b_idx_i     (b_idx_i),
      .b_resp_i    (b_resp_i),
      .evt_o       (evt),
      .evt_valid_o (evt_valid),
      .evt_ready_i (evt_ready_i),
      .busy_o      (busy)
  );

  // Shadow of every command: accepted, end seen, bursts planned but not yet
  // issued, and bursts issued without a write response
  logic [NumCmd-1:0] live_q;
  logic [NumCmd-1:0] ended_q;
  logic [NumCmd-1:0][PlanW-1:0] plan_q;
  logic [NumCmd-1:0][FlightW-1:0] flight_q;
  logic [NumTrk-1:0] trk_live_q;
  logic [NumTrk-1:0][CmdW-1:0] trk_cmd_q;
  logic [NumIdx-1:0] idx_busy_q;
  logic [NumIdx-1:0][CmdW-1:0] idx_cmd_q;
  logic init_q = 1'b1;

  logic [CmdW-1:0] seg_cmd;
  logic [CmdW-1:0] take_cmd;
  logic [CmdW-1:0] skip_cmd;
  logic [CmdW-1:0] b_cmd;
  logic [CmdW-1:0] evt_cmd;
  logic evt_take;
  logic done_take;

  assign seg_cmd = seg_alloc_i ? CmdW'(seg_tag_i) : trk_cmd_q[seg_trk_i];
  assign take_cmd = trk_cmd_q[idx_trk_i];
  assign skip_cmd = trk_cmd_q[skip_trk_i];
  assign b_cmd = idx_cmd_q[b_idx_i[$clog2(NumIdx)-1:0]];
  assign evt_cmd = CmdW'(evt.tag);
  assign evt_take = evt_valid && evt_ready_i;
  assign done_take = evt_take && (evt.kind == EvHostDone);

  // Start in reset
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The planner opens a tracker on a new command and only counts bursts into
  // a live one. It issues or drops no more bursts than it counted, and a write
  // response names an issued burst. Nothing moves during a clear.
  always_comb begin
    if (init_q) assume (!rst_ni);
    if (seg_i && seg_alloc_i) begin
      assume (free && seg_trk_i == free_id && 32'(seg_tag_i) < NumCmd && !live_q[CmdW'(seg_tag_i)]);
    end
    if (seg_i && !seg_alloc_i) begin
      assume (trk_live_q[seg_trk_i] && live_q[seg_cmd] && !ended_q[seg_cmd] &&
              trk_cmd_q[seg_trk_i] == CmdW'(seg_tag_i));
    end
    if (seg_i) assume (32'(plan_q[seg_cmd]) + 32'(seg_nburst_i) < 2 ** PlanW);
    if (idx_take_i) begin
      assume (idx_avail && trk_live_q[idx_trk_i] && live_q[take_cmd] && plan_q[take_cmd] != '0);
    end
    if (skip_i) begin
      assume (trk_live_q[skip_trk_i] && live_q[skip_cmd] &&
              32'(skip_n_i) + 32'(idx_take_i && take_cmd == skip_cmd) <= 32'(plan_q[skip_cmd]));
    end
    if (b_valid_i) begin
      assume (32'(b_idx_i) < NumIdx && idx_busy_q[b_idx_i[$clog2(NumIdx)-1:0]]);
    end
    if (clr_i) assume (!seg_i && !skip_i && !idx_take_i && !b_valid_i);
  end

  // Step the burst counts of every command
  logic [NumCmd-1:0][  PlanW-1:0] plan_d;
  logic [NumCmd-1:0][FlightW-1:0] flight_d;

  always_comb begin
    plan_d   = plan_q;
    flight_d = flight_q;
    for (int c = 0; c < NumCmd; c++) begin
      if (seg_i && seg_cmd == CmdW'(c)) plan_d[c] = plan_d[c] + PlanW'(seg_nburst_i);
      if (idx_take_i && take_cmd == CmdW'(c)) begin
        plan_d[c]   = plan_d[c] - 1'b1;
        flight_d[c] = flight_d[c] + 1'b1;
      end
      if (skip_i && skip_cmd == CmdW'(c)) plan_d[c] = plan_d[c] - PlanW'(skip_n_i);
      if (b_valid_i && b_cmd == CmdW'(c)) flight_d[c] = flight_d[c] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= '0;
      ended_q    <= '0;
      plan_q     <= '0;
      flight_q   <= '0;
      idx_busy_q <= '0;
      trk_live_q <= '0;
    end else if (clr_i) begin
      live_q     <= '0;
      ended_q    <= '0;
      plan_q     <= '0;
      flight_q   <= '0;
      idx_busy_q <= '0;
      trk_live_q <= '0;
    end else begin
      for (int t = 0; t < NumTrk; t++) begin
        if (done_take && trk_cmd_q[t] == evt_cmd) begin
          trk_live_q[t] <= 1'b0;
        end
      end
      if (seg_i && seg_alloc_i) begin
        trk_live_q[seg_trk_i] <= 1'b1;
      end
      plan_q   <= plan_d;
      flight_q <= flight_d;
      if (done_take) begin
        live_q[evt_cmd] <= 1'b0;
      end
      if (seg_i && seg_alloc_i) begin
        live_q[seg_cmd]  <= 1'b1;
        ended_q[seg_cmd] <= seg_end_i;
      end else if (seg_i && seg_end_i) begin
        ended_q[seg_cmd] <= 1'b1;
      end
      if (b_valid_i) begin
        idx_busy_q[b_idx_i[$clog2(NumIdx)-1:0]] <= 1'b0;
      end
      if (idx_take_i) begin
        idx_busy_q[idx[$clog2(NumIdx)-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_i && seg_alloc_i) begin
      trk_cmd_q[seg_trk_i] <= seg_cmd;
    end
    if (idx_take_i) begin
      idx_cmd_q[idx[$clog2(NumIdx)-1:0]] <= take_cmd;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Host done only after the end mark, with every counted burst issued
      // and answered
      done_after_b :
      assert (!done_take || (live_q[evt_cmd] && ended_q[evt_cmd] &&
                                            plan_q[evt_cmd] == '0 && flight_q[evt_cmd] == '0));

      // Every event names a live command
      evt_live : assert (!evt_take || live_q[evt_cmd]);

      // A burst index is offered only while no burst holds it
      idx_free : assert (!idx_avail || (32'(idx) < NumIdx && !idx_busy_q[idx[$clog2(NumIdx)-1:0]]));
    end
  end

  // --------------------------------------------------------------------------
  // Invariants that let k-induction close
  // --------------------------------------------------------------------------

  // Tie the shadow to the unit's own trackers, burst map and event register.
  // A done event that waits in the event register has already freed its
  // tracker in the unit, while the shadow keeps the command live until the
  // event is taken.
  logic evt_done_wait;
  logic evt_err_wait;
  logic [CmdW-1:0] evt_wait_cmd;

  assign evt_done_wait = u_dut.evt_valid_q && (u_dut.evt_q.kind == EvHostDone);
  assign evt_err_wait = u_dut.evt_valid_q && (u_dut.evt_q.kind == EvError);
  assign evt_wait_cmd = CmdW'(u_dut.evt_q.tag);

  always_comb begin
    if (rst_ni && !init_q) begin
      inv_idx_busy : assert (u_dut.idx_busy_q == idx_busy_q);
      inv_evt_kind : assert (!u_dut.evt_valid_q || evt_done_wait || evt_err_wait);
      inv_evt_tag : assert (!u_dut.evt_valid_q || (32'(u_dut.evt_q.tag) < NumCmd &&
                                                    live_q[evt_wait_cmd]));
      inv_done_wait : assert (!evt_done_wait || (ended_q[evt_wait_cmd] && plan_q[evt_wait_cmd] == '0 &&
                                                 flight_q[evt_wait_cmd] == '0));
    end
  end

  for (genvar t = 0; t < NumTrk; t++) begin : g_trk_inv
    logic [CmdW-1:0] cmd;
    logic held;

    assign cmd  = trk_cmd_q[t];
    assign held = trk_live_q[t] && !(evt_done_wait && evt_wait_cmd == cmd);

    always_comb begin
      if (rst_ni && !init_q) begin
        inv_trk_valid : assert (u_dut.trk_valid_q[t] == held);
        inv_trk_state : assert (!held || (live_q[cmd] && u_dut.trk_tag_q[t] == TagW'(cmd) &&
                                          u_dut.trk_end_q[t] == ended_q[cmd] &&
                                          32'(u_dut.trk_count_q[t]) ==
                                          32'(plan_q[cmd]) + 32'(flight_q[cmd])));
        inv_trk_err : assert (!u_dut.trk_err_pend_q[t] ||
                              (u_dut.trk_valid_q[t] && u_dut.trk_err_sent_q[t]));
        inv_trk_err_wait : assert (!(evt_err_wait && u_dut.trk_valid_q[t] && cmd == evt_wait_cmd) ||
                                   (u_dut.trk_err_sent_q[t] && !u_dut.trk_err_pend_q[t]));
        inv_trk_other : assert (!(t == 0 && NumTrk > 1) ||
                                !(u_dut.trk_valid_q[0] && u_dut.trk_valid_q[NumTrk-1] &&
                                  trk_cmd_q[0] == trk_cmd_q[NumTrk-1]));
      end
    end
  end

  for (genvar c = 0; c < NumCmd; c++) begin : g_cmd_inv
    logic [NumTrk-1:0] holders;
    logic [FlightW-1:0] busy_of;

    always_comb begin
      holders = '0;
      for (int t = 0; t < NumTrk; t++) begin
        holders[t] = u_dut.trk_valid_q[t] && trk_cmd_q[t] == CmdW'(c);
      end
      busy_of = '0;
      for (int i = 0; i < NumIdx; i++) begin
        busy_of = busy_of + FlightW'(idx_busy_q[i] && idx_cmd_q[i] == CmdW'(c));
      end
    end

    always_comb begin
      if (rst_ni && !init_q) begin
        inv_cmd_live : assert (live_q[c] == ((|holders) || (evt_done_wait && evt_wait_cmd == CmdW'(c))));
        inv_cmd_flight : assert (flight_q[c] == busy_of);
        inv_cmd_idle : assert (live_q[c] || (plan_q[c] == '0 && flight_q[c] == '0));
      end
    end
  end

  for (genvar i = 0; i < NumIdx; i++) begin : g_idx_inv
    always_comb begin
      if (rst_ni && !init_q) begin
        inv_idx_map : assert (!idx_busy_q[i] || (u_dut.trk_valid_q[u_dut.burst_trk_q[i]] &&
                                                 trk_cmd_q[u_dut.burst_trk_q[i]] == idx_cmd_q[i]));
      end
    end
  end

endmodule

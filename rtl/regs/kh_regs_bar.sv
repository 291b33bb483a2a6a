// BAR0 AXI4 slave

module kh_regs_bar
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type bar_req_t = kh_pkg::bar_req_t,
    parameter type bar_rsp_t = kh_pkg::bar_rsp_t,
    parameter type msix_req_t = kh_pkg::kh_msix_req_t,
    parameter type msix_rsp_t = kh_pkg::kh_msix_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic clr_flr_i,

    input  bar_req_t bar_req_i,
    output bar_rsp_t bar_rsp_o,

    // Register and doorbell beats
    output logic                wr_valid_o,
    output logic [BarAddrW-1:0] wr_addr_o,
    output logic [        63:0] wr_data_o,
    output logic [         7:0] wr_strb_o,
    output logic                db_valid_o,
    output logic [    QidW-1:0] db_qid_o,
    output logic [BarAddrW-1:0] rd_addr_o,
    input  logic [        63:0] rd_data_i,

    // MSI-X table and PBA
    output msix_req_t msix_req_o,
    input  msix_rsp_t msix_rsp_i
);

  // Size of the forwarded windows
  localparam int unsigned MsixTableBytes = Cfg.vectors * 16;
  localparam int unsigned MsixPbaBytes = ((Cfg.vectors + 63) / 64) * 8;
  localparam int unsigned DoorbellBytes = Cfg.num_queues * 8;

  typedef enum logic [1:0] {
    EngIdle,
    EngWrite,
    EngRead
  } eng_state_e;

  typedef enum logic [1:0] {
    RegionLocal,
    RegionDoorbell,
    RegionMsix,
    RegionNone
  } region_e;

  typedef logic [BarAddrW-1:0] addr_t;

  // Requests toward kh_irq still waiting for their answer
  localparam int unsigned MsixOutW = 3;
  localparam logic [MsixOutW-1:0] MsixOutMax = 3'd6;

  eng_state_e state_q;
  eng_state_e state_d;
  logic alive_q;
  logic rd_prio_q;
  logic [BarIdW-1:0] id_q;
  addr_t addr_q;
  addr_t mask_q;
  logic [2:0] size_q;
  logic [7:0] left_q;

  // Intake skid buffers
  localparam int unsigned PortLeftW = 9;
  bar_ax_t aw_in;
  bar_ax_t ar_in;
  bar_w_t w_in;
  logic aw_in_valid;
  logic ar_in_valid;
  logic w_in_valid;
  logic aw_in_ready;
  logic ar_in_ready;
  logic w_in_ready;
  logic w_skid_ready;
  logic w_port_hs;
  logic [PortLeftW-1:0] port_left_q;
  logic [PortLeftW-1:0] port_left_d;
  logic w_accept_q;
  logic b_room_next;

  // W beats held in the intake, and those an FLR clear discards
  localparam int unsigned HeldW = 2;
  logic [HeldW-1:0] w_held_q;
  logic [HeldW-1:0] w_held_d;
  logic [HeldW-1:0] w_drop_q;
  logic [HeldW-1:0] w_drop_d;
  logic w_drop;

  // Beat address decode
  region_e region;
  logic is_pba;
  addr_t beat_base;
  addr_t step;
  addr_t addr_next;

  // Handshakes
  logic boundary_ok;
  logic aw_hs;
  logic ar_hs;
  logic w_hs;
  logic beat_done;
  logic burst_end;
  logic take_aw;
  logic take_ar;

  // B and R queues
  logic [1:0] b_count;
  logic [1:0] unused_r_count;
  bar_b_t b_in;
  logic b_in_valid;
  logic b_in_ready;
  bar_r_t r_in;
  logic r_in_valid;
  logic r_in_ready;

  // MSI-X forwarding
  logic flr_clr;
  logic msix_rd_valid_q;
  logic msix_rd_wait_q;
  logic [MsixOutW-1:0] msix_out_q;
  logic [MsixOutW-1:0] msix_out_now;
  logic msix_room;
  logic msix_take;
  logic msix_rd_done;
  logic msix_rd_abort;
  logic msix_wr_valid;

  // --------------------------------------------------------------------------
  // Intake
  // --------------------------------------------------------------------------

  // Register every request channel
  // The AXI readies then come from flops alone. The skids are not cleared, so
  // a beat taken at the port before or in a clear cycle waits and reaches the
  // engine after the clear. A reset empties them.
  kh_skid #(
      .T(bar_ax_t)
  ) u_aw_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (bar_req_i.aw_valid),
      .in_ready_o (bar_rsp_o.aw_ready),
      .in_data_i  (bar_req_i.aw),
      .out_valid_o(aw_in_valid),
      .out_ready_i(aw_in_ready),
      .out_data_o (aw_in)
  );

  kh_skid #(
      .T(bar_ax_t)
  ) u_ar_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (bar_req_i.ar_valid),
      .in_ready_o (bar_rsp_o.ar_ready),
      .in_data_i  (bar_req_i.ar),
      .out_valid_o(ar_in_valid),
      .out_ready_i(ar_in_ready),
      .out_data_o (ar_in)
  );

  // Take W beats only for the burst the engine holds
  kh_skid #(
      .T(bar_w_t)
  ) u_w_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (bar_req_i.w_valid & w_accept_q),
      .in_ready_o (w_skid_ready),
      .in_data_i  (bar_req_i.w),
      .out_valid_o(w_in_valid),
      .out_ready_i(w_in_ready),
      .out_data_o (w_in)
  );

  assign bar_rsp_o.w_ready = w_skid_ready & w_accept_q;
  assign w_port_hs = bar_req_i.w_valid & bar_rsp_o.w_ready;

  // Count the beats of the engine's write burst still to come
  // No beat is accepted in the cycle the engine takes a burst, because the
  // previous burst had all its beats accepted before its last one was taken.
  always_comb begin
    port_left_d = port_left_q;
    if (aw_hs) begin
      port_left_d = PortLeftW'(aw_in.len) + 1'b1;
    end else if (w_port_hs) begin
      port_left_d = port_left_q - 1'b1;
    end
  end

  // Raise W ready only when the engine takes the beat in the next cycle
  // The engine holds the beat's burst and, by the B count, has room for its
  // B, so the W handshake marks the take for every beat outside the MSI-X
  // window and outside a clear. This keeps the doorbell latency, which is
  // counted from the handshake, and lets no read pass a beat in the intake.
  assign b_room_next = (3'(b_count) + 3'(b_in_valid)) < 3'd2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_left_q <= '0;
      w_accept_q  <= 1'b0;
    end else begin
      port_left_q <= port_left_d;
      w_accept_q  <= (port_left_d != '0) & b_room_next;
    end
  end

  // Count the W beats between the port and the engine
  assign w_held_d = w_held_q + HeldW'(w_port_hs) - HeldW'(w_hs);

  // Mark the held beats at an FLR clear
  // The host sent them ahead of the FLR, so they must not act after it. The
  // engine still takes each one in turn, without effect, so that its burst
  // ends and gets its B.
  assign w_drop   = (w_drop_q != '0);

  always_comb begin
    w_drop_d = w_drop_q;
    if (flr_clr) begin
      w_drop_d = w_held_d;
    end else if (w_hs && w_drop) begin
      w_drop_d = w_drop_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_held_q <= '0;
      w_drop_q <= '0;
    end else begin
      w_held_q <= w_held_d;
      w_drop_q <= w_drop_d;
    end
  end

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  assign beat_base = {addr_q[BarAddrW-1:3], 3'b000};

  always_comb begin
    region = RegionNone;
    is_pba = 1'b0;
    if (beat_base < BarDoorbellBase) begin
      region = RegionLocal;
    end else if (beat_base < BarDoorbellBase + addr_t'(DoorbellBytes)) begin
      region = RegionDoorbell;
    end else if ((beat_base >= BarMsixTableBase) &&
                 (beat_base < BarMsixTableBase + addr_t'(MsixTableBytes))) begin
      region = RegionMsix;
    end else if ((beat_base >= BarMsixPbaBase) &&
                 (beat_base < BarMsixPbaBase + addr_t'(MsixPbaBytes))) begin
      region = RegionMsix;
      is_pba = 1'b1;
    end
  end

  // Step to the next beat
  // The mask keeps the wrap boundary: all ones for INCR, zero for FIXED.
  assign step = addr_t'(1) << size_q;
  assign addr_next = (addr_q & ~mask_q) | ((((addr_q & ~(step - 1'b1))) + step) & mask_q);

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------

  // Take a new burst when idle or with the last beat of the current one
  assign boundary_ok = alive_q & ~clr_i & ((state_q == EngIdle) | burst_end);
  assign take_aw = aw_in_valid & ~(ar_in_valid & rd_prio_q);
  assign take_ar = ar_in_valid & ~(aw_in_valid & ~rd_prio_q);

  assign aw_in_ready = boundary_ok & take_aw;
  assign ar_in_ready = boundary_ok & take_ar;
  assign aw_hs = aw_in_valid & aw_in_ready;
  assign ar_hs = ar_in_valid & ar_in_ready;

  // Take a W beat when its B slot and any MSI-X target are ready
  // A discarded beat does not wait for kh_irq.
  assign msix_wr_valid = (state_q == EngWrite) & alive_q & ~clr_i & w_in_valid &
      b_in_ready & msix_room & ~w_drop & (region == RegionMsix);
  assign w_in_ready = (state_q == EngWrite) & alive_q & ~clr_i & b_in_ready &
      ((region != RegionMsix) | w_drop | (msix_room & msix_rsp_i.ready));
  assign w_hs = w_in_valid & w_in_ready;

  // Push a read beat
  always_comb begin
    r_in_valid = 1'b0;
    r_in.id = id_q;
    r_in.resp = AxiRespOkay;
    r_in.last = (left_q == '0);
    r_in.data = '0;
    if (state_q == EngRead && alive_q) begin
      if (region == RegionMsix) begin
        r_in_valid = msix_rd_done | msix_rd_abort;
        r_in.data  = msix_rd_done ? msix_rsp_i.rdata : '0;
      end else begin
        // Offer a register beat only when the R queue has room, so its data
        // is sampled in the cycle it is taken
        r_in_valid = r_in_ready;
        r_in.data  = (region == RegionLocal) ? rd_data_i : '0;
      end
    end
  end

  assign beat_done = w_hs | (r_in_valid & r_in_ready);
  assign burst_end = beat_done & (left_q == '0);

  // --------------------------------------------------------------------------
  // Burst state
  // --------------------------------------------------------------------------

  always_comb begin
    state_d = state_q;
    if (burst_end) begin
      state_d = EngIdle;
    end
    if (aw_hs) begin
      state_d = EngWrite;
    end else if (ar_hs) begin
      state_d = EngRead;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= EngIdle;
      alive_q   <= 1'b0;
      rd_prio_q <= 1'b0;
    end else begin
      state_q <= state_d;
      alive_q <= 1'b1;
      if (aw_hs) begin
        rd_prio_q <= 1'b1;
      end else if (ar_hs) begin
        rd_prio_q <= 1'b0;
      end
    end
  end

  // Pick the accepted address
  // Sizes above the bus width are treated as 8 bytes.
  bar_ax_t ax;
  logic [2:0] ax_size;
  addr_t ax_mask;

  assign ax = aw_hs ? aw_in : ar_in;
  assign ax_size = (ax.size > 3'd3) ? 3'd3 : ax.size;

  always_comb begin
    unique case (ax.burst)
      2'b00:   ax_mask = '0;
      2'b10:   ax_mask = ((addr_t'(ax.len) + 1'b1) << ax_size) - 1'b1;
      default: ax_mask = '1;
    endcase
  end

  // Load a burst or step its address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_q   <= '0;
      addr_q <= '0;
      mask_q <= '0;
      size_q <= '0;
      left_q <= '0;
    end else if (aw_hs || ar_hs) begin
      id_q   <= ax.id;
      addr_q <= ax.addr;
      size_q <= ax_size;
      left_q <= ax.len;
      mask_q <= ax_mask;
    end else if (beat_done) begin
      addr_q <= addr_next;
      left_q <= left_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------

  assign b_in_valid = w_hs & (left_q == '0);
  assign b_in.id = id_q;
  assign b_in.resp = AxiRespOkay;

  kh_fifo #(
      .T    (bar_b_t),
      .Depth(2)
  ) u_b_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (b_in_valid),
      .in_ready_o (b_in_ready),
      .in_data_i  (b_in),
      .out_valid_o(bar_rsp_o.b_valid),
      .out_ready_i(bar_req_i.b_ready),
      .out_data_o (bar_rsp_o.b),
      .count_o    (b_count)
  );

  kh_fifo #(
      .T    (bar_r_t),
      .Depth(2)
  ) u_r_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (r_in_valid),
      .in_ready_o (r_in_ready),
      .in_data_i  (r_in),
      .out_valid_o(bar_rsp_o.r_valid),
      .out_ready_i(bar_req_i.r_ready),
      .out_data_o (bar_rsp_o.r),
      .count_o    (unused_r_count)
  );

  // --------------------------------------------------------------------------
  // Register and doorbell beats
  // --------------------------------------------------------------------------

  assign wr_valid_o = w_hs & ~w_drop & (region == RegionLocal);
  assign wr_addr_o = beat_base;
  assign wr_data_o = w_in.data;
  assign wr_strb_o = w_in.strb;
  assign db_valid_o = w_hs & ~w_drop & (region == RegionDoorbell);
  assign db_qid_o = QidW'(beat_base[11:3]);
  assign rd_addr_o = beat_base;

  // --------------------------------------------------------------------------
  // MSI-X forwarding
  // --------------------------------------------------------------------------

  // Issue a read beat once the R queue has room for its answer
  // kh_irq answers every request, write or read, with one rvalid in order, so
  // the read data is the answer that leaves no request outstanding. A
  // controller reset clear keeps kh_irq's table and its pending answers. An
  // FLR clear drops them, so a read waiting then returns zero data.
  assign flr_clr = clr_i & clr_flr_i;
  assign msix_take = msix_req_o.valid & msix_rsp_i.ready;
  assign msix_out_now = msix_out_q + MsixOutW'(msix_take);
  assign msix_room = (msix_out_q < MsixOutMax);
  assign msix_rd_done = (msix_rd_wait_q | (msix_take & msix_rd_valid_q)) & msix_rsp_i.rvalid &
      (msix_out_now == MsixOutW'(1));
  assign msix_rd_abort = msix_rd_wait_q & flr_clr & ~msix_rd_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msix_rd_valid_q <= 1'b0;
      msix_rd_wait_q  <= 1'b0;
      msix_out_q      <= '0;
    end else begin
      if (state_q == EngRead && region == RegionMsix && !msix_rd_valid_q && !msix_rd_wait_q &&
          r_in_ready && !clr_i) begin
        msix_rd_valid_q <= 1'b1;
      end else if (msix_take) begin
        msix_rd_valid_q <= 1'b0;
      end
      if (msix_rd_done || msix_rd_abort) begin
        msix_rd_wait_q <= 1'b0;
      end else if (msix_take && msix_rd_valid_q) begin
        msix_rd_wait_q <= 1'b1;
      end
      if (flr_clr) begin
        msix_out_q <= '0;
      end else begin
        msix_out_q <= msix_out_now - MsixOutW'(msix_rsp_i.rvalid && msix_out_now != '0);
      end
    end
  end

  always_comb begin
    msix_req_o.valid = msix_wr_valid | msix_rd_valid_q;
    msix_req_o.write = (state_q == EngWrite);
    msix_req_o.addr  = is_pba ? 12'(beat_base - BarMsixPbaBase) : 12'(beat_base - BarMsixTableBase);
    msix_req_o.wdata = (state_q == EngWrite) ? w_in.data : '0;
    msix_req_o.wstrb = (state_q == EngWrite) ? w_in.strb : '0;
    msix_req_o.pba   = is_pba;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Host side stability
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bar_req_i.aw_valid && !bar_rsp_o.aw_ready |=> bar_req_i.aw_valid && $stable(
      bar_req_i.aw
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bar_req_i.ar_valid && !bar_rsp_o.ar_ready |=> bar_req_i.ar_valid && $stable(
      bar_req_i.ar
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bar_req_i.w_valid && !bar_rsp_o.w_ready |=> bar_req_i.w_valid && $stable(
      bar_req_i.w
  ));

  // WLAST matches the burst length
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_hs |-> w_in.last == (left_q == '0));

  // W beats belong to the engine's write burst alone
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_port_hs |-> !aw_hs);
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_in_valid |-> state_q == EngWrite);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_port_hs |-> state_q == EngWrite && port_left_q != '0);

  // A beat outside the MSI-X window is taken in the cycle after its handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_in_valid && region != RegionMsix && !clr_i |-> w_in_ready);

  // The held count follows the W skid
  assert property (@(posedge clk_i) disable iff (!rst_ni) (w_held_q != '0) == w_in_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_held_q <= HeldW'(2));
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_drop_q <= w_held_q);

  // Every beat held at an FLR clear is discarded, and none reaches a register
  assert property (@(posedge clk_i) disable iff (!rst_ni) flr_clr |=> w_drop_q == w_held_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_drop |-> !wr_valid_o && !db_valid_o && !msix_req_o.valid);

  // The engine takes nothing in a clear
  assert property (@(posedge clk_i) disable iff (!rst_ni) clr_i |-> !aw_hs && !ar_hs && !w_hs);

  // MSI-X requests are held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    msix_req_o.valid && !msix_rsp_i.ready |=> msix_req_o.valid && $stable(
      msix_req_o
  ));

  // At most one read is outstanding toward kh_irq
  assert property (@(posedge clk_i) disable iff (!rst_ni) msix_rd_wait_q |-> !msix_rd_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) msix_rsp_i.rvalid |-> msix_out_now != '0);

  // Read and write bursts never overlap
  assert property (@(posedge clk_i) disable iff (!rst_ni) msix_rd_valid_q |-> state_q == EngRead);
`endif

endmodule

// Power management, clock enables and reset drain

module kh_pm
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type rb_req_t = kh_pkg::kh_rb_req_t,
    parameter type rb_rsp_t = kh_pkg::kh_rb_rsp_t,
    parameter type pm_ctl_t = kh_pkg::kh_pm_ctl_t,
    // Idle cycles a unit keeps its clock after its last activity
    parameter int unsigned IdleHold = 4,
    // Idle cycles in a drain before the reset event. They must cover the 16
    // cycles in which kh_media may still act on a cancel taken by kh_cmdctx.
    parameter int unsigned DrainQuiet = 20,
    parameter logic [15:0] PrescaleReset = 16'd479
) (
    input logic clk_i,
    input logic rst_ni,

    // Clock enables
    input  logic [NumGated-1:0] busy_i,
    input  logic [NumGated-1:0] wake_i,
    output logic [NumGated-1:0] clk_en_o,
    input  logic                dft_test_en_i,

    // Drain and clear
    output pm_ctl_t pm_ctl_o,
    output logic    clr_o,
    input  logic    drain_req_i,
    output logic    drain_done_o,
    input  logic    flr_req_i,
    output logic    flr_done_o,

    // Quiesce
    input  logic quiesce_req_i,
    output logic quiesce_ack_o,

    // Time base
    output logic [StampW-1:0] tb_now_o,
    output logic              tb_tick_o,

    // Firmware window
    input  rb_req_t rb_req_i,
    output rb_rsp_t rb_rsp_o,
    output logic    irq_o
);

  localparam int unsigned HoldW = $clog2(IdleHold);
  localparam int unsigned QuietW = $clog2(DrainQuiet);

  // Window offsets
  localparam logic [11:0] RegStatus = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegResetAck = 12'h008;
  localparam logic [11:0] RegPrescale = 12'h00c;
  localparam logic [11:0] RegNow = 12'h010;
  localparam logic [11:0] RegBusy = 12'h014;
  localparam logic [11:0] RegClkEn = 12'h018;
  localparam logic [11:0] RegWake = 12'h01c;

  typedef enum logic [2:0] {
    DrIdle = 3'd0,
    DrWait = 3'd1,
    DrAck = 3'd2,
    DrClear = 3'd3,
    DrDone = 3'd4,
    DrRelease = 3'd5
  } drain_state_e;

  drain_state_e state_q;
  drain_state_e state_d;
  logic rsn_cc_q;
  logic rsn_flr_q;
  logic evt_q;
  logic clr_q;
  logic idle_q;
  logic [QuietW-1:0] quiet_q;
  logic all_idle;
  logic reset_ack;

  logic fw_quiesce_q;
  logic quiesce_req;
  logic quiesce_ack_q;
  logic stop_fetch_q;

  logic [15:0] prescale_q;
  logic [15:0] count_q;
  logic [StampW-1:0] now_q;
  logic tick_q;

  logic alive_q;
  logic rvalid_q;
  logic [31:0] rdata_q;
  logic err_q;
  logic rb_take;
  logic rb_write;
  logic [15:0] rb_merged;
  logic [31:0] rb_rdata;
  logic rb_hit;

  logic [NumGated-1:0] clk_en_q;

  // Config fields that do not shape this unit
  logic unused_cfg;
  assign unused_cfg = ^{Cfg.num_queues, Cfg.pi_en};

  // --------------------------------------------------------------------------
  // Clock enables
  // --------------------------------------------------------------------------

  // Hold each enable for IdleHold cycles after the last busy or wake
  // The enable is registered, so it follows activity one cycle late and
  // stays up through the IdleHold cycles after activity ends.
  // Every enable is high during reset, so each unit takes the reset with its
  // clock running, as it takes a clear. Assertions that a unit started before
  // the reset are then ended by it. The enables fall in the first cycle after
  // reset unless the unit is active.
  // Every enable is also high in the first drain cycle, because units read the
  // drain flag and may turn busy on it without any other input.
  logic drain_start;

  assign drain_start = (state_q == DrIdle) && (state_d == DrWait);

  for (genvar u = 0; u < NumGated; u++) begin : g_unit
    logic active;
    logic [HoldW-1:0] hold_q;

    assign active = busy_i[u] | wake_i[u];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q <= '0;
        clk_en_q[u] <= 1'b1;
      end else begin
        if (active) begin
          hold_q <= HoldW'(IdleHold - 1);
        end else if (hold_q != '0) begin
          hold_q <= hold_q - 1'b1;
        end
        clk_en_q[u] <= active | (hold_q != '0) | drain_start | (state_d == DrClear) | dft_test_en_i;
      end
    end
  end

  assign clk_en_o = clk_en_q;

  // --------------------------------------------------------------------------
  // Drain and clear
  // --------------------------------------------------------------------------

  // Treat the units as drained after DrainQuiet quiet cycles in Wait
  assign all_idle = ~|busy_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DrIdle: begin
        if (drain_req_i || flr_req_i) begin
          state_d = DrWait;
        end
      end
      DrWait: begin
        if (all_idle && (quiet_q == QuietW'(DrainQuiet - 1))) begin
          state_d = DrAck;
        end
      end
      DrAck: begin
        if (reset_ack) begin
          state_d = DrClear;
        end
      end
      DrClear: state_d = DrDone;
      DrDone:  state_d = DrRelease;
      DrRelease: begin
        // An FLR is done once the function drops its request
        if (!(rsn_flr_q && flr_req_i)) begin
          state_d = DrIdle;
        end
      end
      default: state_d = DrIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DrIdle;
      rsn_cc_q <= 1'b0;
      rsn_flr_q <= 1'b0;
      evt_q <= 1'b0;
      clr_q <= 1'b0;
      idle_q <= 1'b0;
      quiet_q <= '0;
    end else begin
      state_q <= state_d;
      clr_q   <= (state_d == DrClear);
      idle_q  <= all_idle;

      // Count quiet cycles in Wait
      if (state_q != DrWait || !all_idle) begin
        quiet_q <= '0;
      end else if (quiet_q != QuietW'(DrainQuiet - 1)) begin
        quiet_q <= quiet_q + 1'b1;
      end

      // Collect the reasons until the clear
      if (state_q == DrIdle && state_d == DrIdle) begin
        rsn_cc_q  <= 1'b0;
        rsn_flr_q <= 1'b0;
      end else if (state_q == DrIdle || state_q == DrWait || state_q == DrAck) begin
        rsn_cc_q  <= rsn_cc_q | drain_req_i;
        rsn_flr_q <= rsn_flr_q | flr_req_i;
      end

      if (state_q == DrWait && state_d == DrAck) begin
        evt_q <= 1'b1;
      end else if (reset_ack) begin
        evt_q <= 1'b0;
      end
    end
  end

  assign clr_o = clr_q;
  assign drain_done_o = (state_q == DrDone) & rsn_cc_q;
  assign flr_done_o = (state_q == DrRelease) & rsn_flr_q;
  assign irq_o = evt_q;

  // --------------------------------------------------------------------------
  // Quiesce
  // --------------------------------------------------------------------------

  // Acknowledge once fetch has been stopped and every unit is idle
  // The acknowledge holds until the request falls, even if firmware posts
  // completions meanwhile.
  assign quiesce_req = quiesce_req_i | fw_quiesce_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiesce_ack_q <= 1'b0;
      stop_fetch_q  <= 1'b0;
    end else begin
      stop_fetch_q <= quiesce_req | (state_d != DrIdle && state_d != DrRelease);
      if (!quiesce_req) begin
        quiesce_ack_q <= 1'b0;
      end else if (stop_fetch_q && all_idle && idle_q) begin
        quiesce_ack_q <= 1'b1;
      end
    end
  end

  assign quiesce_ack_o = quiesce_ack_q;

  always_comb begin
    pm_ctl_o = '0;
    pm_ctl_o.stop_fetch = stop_fetch_q;
    pm_ctl_o.drain = (state_q == DrWait) | (state_q == DrAck) | (state_q == DrClear) |
        (state_q == DrDone);
    pm_ctl_o.flr = rsn_flr_q & (state_q != DrIdle);
    pm_ctl_o.quiesced = quiesce_ack_q;
  end

  // --------------------------------------------------------------------------
  // Time base
  // --------------------------------------------------------------------------

  // Tick when the count reaches the prescaler
  // A compare of at least, not equal, lets a smaller prescaler take effect at
  // once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      now_q   <= '0;
      tick_q  <= 1'b0;
    end else begin
      if (count_q >= prescale_q) begin
        count_q <= '0;
        now_q   <= now_q + 1'b1;
        tick_q  <= 1'b1;
      end else begin
        count_q <= count_q + 1'b1;
        tick_q  <= 1'b0;
      end
    end
  end

  assign tb_now_o  = now_q;
  assign tb_tick_o = tick_q;

  // --------------------------------------------------------------------------
  // Firmware window
  // --------------------------------------------------------------------------

  // Take one request per cycle once out of reset
  assign rb_take   = rb_req_i.valid & alive_q;
  assign rb_write  = rb_take & rb_req_i.write;

  always_comb begin
    rb_hit   = 1'b1;
    rb_rdata = '0;
    unique case (rb_req_i.addr)
      RegStatus: begin
        rb_rdata[0] = quiesce_req & ~quiesce_ack_q;
        rb_rdata[1] = quiesce_ack_q;
        rb_rdata[2] = (state_q != DrIdle);
        rb_rdata[3] = evt_q;
        rb_rdata[4] = rsn_cc_q;
        rb_rdata[5] = rsn_flr_q;
        rb_rdata[10:8] = state_q;
      end
      RegCtrl: rb_rdata[0] = fw_quiesce_q;
      RegResetAck: rb_rdata = '0;
      RegPrescale: rb_rdata[15:0] = prescale_q;
      RegNow: rb_rdata[StampW-1:0] = now_q;
      RegBusy: rb_rdata[NumGated-1:0] = busy_i;
      RegClkEn: rb_rdata[NumGated-1:0] = clk_en_q;
      RegWake: rb_rdata[NumGated-1:0] = wake_i;
      default: rb_hit = 1'b0;
    endcase
  end

  // Keep bytes that are not strobed
  for (genvar b = 0; b < 2; b++) begin : g_merge
    assign rb_merged[8*b+:8] = rb_req_i.wstrb[b] ? rb_req_i.wdata[8*b+:8] : rb_rdata[8*b+:8];
  end

  assign reset_ack = rb_write & (rb_req_i.addr == RegResetAck) & rb_req_i.wstrb[0] &
      rb_req_i.wdata[0] & (state_q == DrAck);

  // Settings, kept across every clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_quiesce_q <= 1'b0;
      prescale_q   <= PrescaleReset;
    end else if (rb_write) begin
      if (rb_req_i.addr == RegCtrl) begin
        fw_quiesce_q <= rb_merged[0];
      end
      if (rb_req_i.addr == RegPrescale) begin
        prescale_q <= rb_merged[15:0];
      end
    end
  end

  // Answer one cycle after the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q  <= 1'b0;
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
      err_q    <= 1'b0;
    end else begin
      alive_q  <= 1'b1;
      rvalid_q <= rb_take;
      if (rb_take) begin
        rdata_q <= rb_req_i.write ? '0 : rb_rdata;
        err_q   <= ~rb_hit;
      end
    end
  end

  assign rb_rsp_o.ready = alive_q;
  assign rb_rsp_o.rvalid = rvalid_q;
  assign rb_rsp_o.rdata = rdata_q;
  assign rb_rsp_o.err = err_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Parameters
  initial begin
    assert (IdleHold >= 2)
    else $fatal(1, "kh_pm: IdleHold must be at least 2");
    assert (DrainQuiet >= 2)
    else $fatal(1, "kh_pm: DrainQuiet must be at least 2");
  end

  // A busy unit keeps its clock one cycle later
  for (genvar u = 0; u < NumGated; u++) begin : g_en_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni) busy_i[u] |=> clk_en_o[u]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) wake_i[u] |=> clk_en_o[u]);
  end

  // Every clock is on during a clear and in the first drain cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) clr_o |-> &clk_en_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_start |=> &clk_en_o);

  // Clear is one cycle, and comes only with the drain flag
  assert property (@(posedge clk_i) disable iff (!rst_ni) clr_o |=> !clr_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) clr_o |-> pm_ctl_o.drain);

  // Fetch is stopped for the whole drain and while quiesced
  assert property (@(posedge clk_i) disable iff (!rst_ni) pm_ctl_o.drain |-> pm_ctl_o.stop_fetch);
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesce_ack_o |-> pm_ctl_o.stop_fetch);

  // Wait lasts DrainQuiet cycles from its start and from any busy cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == DrIdle && state_d == DrWait |=> (state_q == DrWait) [* DrainQuiet]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == DrWait && !all_idle |=> (state_q == DrWait) [* DrainQuiet]);

  // The clear follows a firmware acknowledge
  assert property (@(posedge clk_i) disable iff (!rst_ni) reset_ack |=> clr_o);

  // Time base tick is a single-cycle pulse
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_tick_o && prescale_q != '0 |=> !tb_tick_o);

  // Window requests are answered one cycle later
  assert property (@(posedge clk_i) disable iff (!rst_ni) rb_take |=> rb_rsp_o.rvalid);
`endif

endmodule

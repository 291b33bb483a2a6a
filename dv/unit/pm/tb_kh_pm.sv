// kh_pm unit testbench

module tb_kh_pm;
  import kh_pkg::*;

  localparam int unsigned NumUnits = NumGated;
  localparam int unsigned Watchdog = 200000;
  // Idle cycles in a drain before the reset event
  localparam int unsigned DrainQuiet = 20;

  // Window offsets
  localparam logic [11:0] RegStatus = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegResetAck = 12'h008;
  localparam logic [11:0] RegPrescale = 12'h00c;
  localparam logic [11:0] RegNow = 12'h010;
  localparam logic [11:0] RegBusy = 12'h014;
  localparam logic [11:0] RegClkEn = 12'h018;
  localparam logic [11:0] RegWake = 12'h01c;

  logic clk = 1'b0;
  logic rst_n;
  logic [NumUnits-1:0] busy;
  logic [NumUnits-1:0] wake;
  logic [NumUnits-1:0] clk_en;
  logic test_en;
  kh_pm_ctl_t pm_ctl;
  logic clr;
  logic drain_req;
  logic drain_done;
  logic flr_req;
  logic flr_done;
  logic quiesce_req;
  logic quiesce_ack;
  logic [StampW-1:0] tb_now;
  logic tb_tick;
  kh_rb_req_t rb_req;
  kh_rb_rsp_t rb_rsp;
  logic irq;

  kh_pm dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .busy_i       (busy),
      .wake_i       (wake),
      .clk_en_o     (clk_en),
      .dft_test_en_i(test_en),
      .pm_ctl_o     (pm_ctl),
      .clr_o        (clr),
      .drain_req_i  (drain_req),
      .drain_done_o (drain_done),
      .flr_req_i    (flr_req),
      .flr_done_o   (flr_done),
      .quiesce_req_i(quiesce_req),
      .quiesce_ack_o(quiesce_ack),
      .tb_now_o     (tb_now),
      .tb_tick_o    (tb_tick),
      .rb_req_i     (rb_req),
      .rb_rsp_o     (rb_rsp),
      .irq_o        (irq)
  );

  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  typedef enum int {
    MIdle,
    MWait,
    MAck,
    MClear,
    MDone,
    MRelease
  } m_state_e;

  // Expected outputs for the current cycle
  logic [NumUnits-1:0] e_clk_en;
  logic e_clr;
  logic e_stop;
  logic e_drain;
  logic e_flr;
  logic e_ack;
  logic e_irq;
  logic e_drain_done;
  logic e_flr_done;
  logic e_tick;
  logic [15:0] e_now;
  logic e_rvalid;
  logic [31:0] e_rdata;
  logic e_err;
  logic e_ready;

  // Model state
  m_state_e m_state;
  logic m_rsn_cc;
  logic m_rsn_flr;
  logic m_idle_prev;
  int unsigned m_quiet;
  logic [3:0] m_act_hist[NumUnits];
  logic m_test_prev;
  logic m_fw_quiesce;
  logic [15:0] m_prescale;
  logic [15:0] m_count;
  logic m_alive;
  int unsigned cycle;
  bit model_on;

  task automatic model_reset();
    m_state = MIdle;
    m_rsn_cc = 0;
    m_rsn_flr = 0;
    m_idle_prev = 0;
    m_quiet = 0;
    for (int u = 0; u < NumUnits; u++) m_act_hist[u] = '0;
    m_test_prev = 0;
    m_fw_quiesce = 0;
    m_prescale = 16'd479;
    m_count = 0;
    m_alive = 0;
    e_clk_en = '0;
    e_clr = 0;
    e_stop = 0;
    e_drain = 0;
    e_flr = 0;
    e_ack = 0;
    e_irq = 0;
    e_drain_done = 0;
    e_flr_done = 0;
    e_tick = 0;
    e_now = 0;
    e_rvalid = 0;
    e_rdata = 0;
    e_err = 0;
    e_ready = 0;
  endtask

  // Read value of a window register before this cycle's update
  function automatic logic [31:0] model_read(input logic [11:0] addr, output logic hit);
    logic [31:0] v;
    v   = '0;
    hit = 1'b1;
    case (addr)
      RegStatus: begin
        v[0] = (quiesce_req | m_fw_quiesce) & ~e_ack;
        v[1] = e_ack;
        v[2] = (m_state != MIdle);
        v[3] = e_irq;
        v[4] = m_rsn_cc;
        v[5] = m_rsn_flr;
        case (m_state)
          MIdle: v[10:8] = 3'd0;
          MWait: v[10:8] = 3'd1;
          MAck: v[10:8] = 3'd2;
          MClear: v[10:8] = 3'd3;
          MDone: v[10:8] = 3'd4;
          default: v[10:8] = 3'd5;
        endcase
      end
      RegCtrl: v[0] = m_fw_quiesce;
      RegResetAck: v = '0;
      RegPrescale: v[15:0] = m_prescale;
      RegNow: v[15:0] = e_now;
      RegBusy: v[NumUnits-1:0] = busy;
      RegClkEn: v[NumUnits-1:0] = e_clk_en;
      RegWake: v[NumUnits-1:0] = wake;
      default: hit = 1'b0;
    endcase
    return v;
  endfunction

  // Advance the model over one clock edge, from the inputs of this cycle
  task automatic model_step();
    logic all_idle;
    logic take;
    logic hit;
    logic [31:0] rv;
    logic ack_write;
    logic q_req;
    m_state_e next;
    logic [NumUnits-1:0] n_en;
    logic n_ack;
    logic n_stop;
    logic [15:0] prescale_before;

    prescale_before = m_prescale;
    all_idle = (busy == '0);
    take = rb_req.valid & m_alive;
    rv = model_read(rb_req.addr, hit);
    ack_write = take & rb_req.write & (rb_req.addr == RegResetAck) & rb_req.wstrb[0] &
        rb_req.wdata[0] & (m_state == MAck);
    q_req = quiesce_req | m_fw_quiesce;

    // Drain sequence
    next = m_state;
    case (m_state)
      MIdle: if (drain_req || flr_req) next = MWait;
      MWait: if (all_idle && m_quiet + 1 >= DrainQuiet) next = MAck;
      MAck: if (ack_write) next = MClear;
      MClear: next = MDone;
      MDone: next = MRelease;
      MRelease: if (!(m_rsn_flr && flr_req)) next = MIdle;
      default: next = MIdle;
    endcase

    // Clock enables: four cycles of history, the first drain cycle, the clear and the test enable
    for (int u = 0; u < NumUnits; u++) begin
      logic act;
      act = busy[u] | wake[u];
      n_en[u] = act | (|m_act_hist[u][2:0]) | (m_state == MIdle && next == MWait) | (next == MClear) |
          test_en;
      m_act_hist[u] = {m_act_hist[u][2:0], act};
    end

    // Quiesce
    n_stop = q_req | (next != MIdle && next != MRelease);
    if (!q_req) n_ack = 1'b0;
    else n_ack = e_ack | (e_stop & all_idle & m_idle_prev);

    // Reasons
    if (m_state == MIdle && next == MIdle) begin
      m_rsn_cc  = 0;
      m_rsn_flr = 0;
    end else if (m_state == MIdle || m_state == MWait || m_state == MAck) begin
      m_rsn_cc  = m_rsn_cc | drain_req;
      m_rsn_flr = m_rsn_flr | flr_req;
    end

    // Reset event
    if (m_state == MWait && next == MAck) e_irq = 1'b1;
    else if (ack_write) e_irq = 1'b0;

    // Window response
    e_rvalid = take;
    if (take) begin
      e_rdata = rb_req.write ? '0 : rv;
      e_err   = ~hit;
    end
    if (take && rb_req.write) begin
      logic [15:0] merged;
      for (int b = 0; b < 2; b++)
      merged[8*b+:8] = rb_req.wstrb[b] ? rb_req.wdata[8*b+:8] : rv[8*b+:8];
      if (rb_req.addr == RegCtrl) m_fw_quiesce = merged[0];
      if (rb_req.addr == RegPrescale) m_prescale = merged;
    end

    // Time base, with the prescaler value from before this edge
    e_tick = 1'b0;
    if (m_count >= prescale_before) begin
      m_count = 0;
      e_now   = e_now + 1'b1;
      e_tick  = 1'b1;
    end else begin
      m_count = m_count + 1'b1;
    end

    // Commit
    m_quiet = (m_state == MWait && all_idle) ? m_quiet + 1 : 0;
    m_state = next;
    m_idle_prev = all_idle;
    e_clk_en = n_en;
    e_stop = n_stop;
    e_ack = n_ack;
    e_clr = (next == MClear);
    e_drain = (next == MWait) || (next == MAck) || (next == MClear) || (next == MDone);
    e_flr = m_rsn_flr && (next != MIdle);
    e_drain_done = (next == MDone) && m_rsn_cc;
    e_flr_done = (next == MRelease) && m_rsn_flr;
    m_alive = 1'b1;
    e_ready = 1'b1;
  endtask

  // Compare after the edge has settled
  int unsigned errors = 0;

  task automatic fail(input string what);
    $display("[%0d] MISMATCH %s", cycle, what);
    errors++;
    $fatal(1, "tb_kh_pm: %s", what);
  endtask

  task automatic check_outputs();
    if (clk_en !== e_clk_en) fail($sformatf("clk_en %b expected %b", clk_en, e_clk_en));
    if (clr !== e_clr) fail($sformatf("clr %b expected %b", clr, e_clr));
    if (pm_ctl.stop_fetch !== e_stop)
      fail($sformatf("stop_fetch %b expected %b", pm_ctl.stop_fetch, e_stop));
    if (pm_ctl.drain !== e_drain) fail($sformatf("drain %b expected %b", pm_ctl.drain, e_drain));
    if (pm_ctl.flr !== e_flr) fail($sformatf("flr %b expected %b", pm_ctl.flr, e_flr));
    if (pm_ctl.quiesced !== e_ack) fail("quiesced");
    if (quiesce_ack !== e_ack) fail($sformatf("quiesce_ack %b expected %b", quiesce_ack, e_ack));
    if (irq !== e_irq) fail($sformatf("irq %b expected %b", irq, e_irq));
    if (drain_done !== e_drain_done) fail("drain_done");
    if (flr_done !== e_flr_done) fail("flr_done");
    if (tb_tick !== e_tick) fail($sformatf("tb_tick %b expected %b", tb_tick, e_tick));
    if (tb_now !== e_now) fail($sformatf("tb_now %0d expected %0d", tb_now, e_now));
    if (rb_rsp.ready !== e_ready) fail("rb ready");
    if (rb_rsp.rvalid !== e_rvalid) fail("rb rvalid");
    if (e_rvalid && (rb_rsp.rdata !== e_rdata || rb_rsp.err !== e_err)) begin
      fail($sformatf("rb rdata %h err %b expected %h %b", rb_rsp.rdata, rb_rsp.err, e_rdata, e_err
           ));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else if (model_on) begin
      model_step();
    end
  end

  // Events seen, so a run that never reached a case fails
  int unsigned n_clr, n_flr_clr, n_drain_done, n_flr_done, n_ack, n_tick, n_rb_err;

  always @(posedge clk) begin
    if (rst_n) begin
      n_clr += clr;
      n_flr_clr += clr & pm_ctl.flr;
      n_drain_done += drain_done;
      n_flr_done += flr_done & ~$past(flr_done);
      n_ack += quiesce_ack & ~$past(quiesce_ack);
      n_tick += tb_tick;
      n_rb_err += rb_rsp.rvalid & rb_rsp.err;
    end
  end

  always @(negedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "tb_kh_pm: watchdog expired at cycle %0d", cycle);
    if (rst_n && model_on) check_outputs();
  end

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------

  // Inputs change only just after the falling edge
  task automatic tick(input int n = 1);
    repeat (n) @(negedge clk);
    #1;
  endtask

  task automatic idle_inputs();
    busy   = '0;
    wake   = '0;
    rb_req = '0;
  endtask

  // One window access, answer checked by the model
  task automatic rb_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                           output logic [31:0] rdata);
    rb_req.valid = 1'b1;
    rb_req.write = write;
    rb_req.addr  = addr;
    rb_req.wdata = wdata;
    rb_req.wstrb = write ? 4'hf : 4'h0;
    while (!rb_rsp.ready) tick();
    tick();
    rb_req = '0;
    rdata  = rb_rsp.rdata;
    if (!rb_rsp.rvalid) fail("no window answer");
  endtask

  task automatic rb_write(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    rb_access(1'b1, addr, wdata, unused);
  endtask

  task automatic rb_read(input logic [11:0] addr, output logic [31:0] rdata);
    rb_access(1'b0, addr, '0, rdata);
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    tick(cycles);
    rst_n = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  // Exactly four enabled cycles after a single active cycle
  task automatic test_hysteresis();
    $display("[%0d] hysteresis", cycle);
    for (int u = 0; u < NumUnits; u++) begin
      for (int kind = 0; kind < 2; kind++) begin
        int high;
        tick(8);
        if (clk_en[u]) fail("enable not idle before pulse");
        if (kind == 0) busy[u] = 1'b1;
        else wake[u] = 1'b1;
        tick();
        busy[u] = 1'b0;
        wake[u] = 1'b0;
        high = 0;
        for (int c = 0; c < 8; c++) begin
          if (clk_en[u]) high++;
          else if (c < 4) fail("enable dropped early");
          tick();
        end
        if (high != 4) fail($sformatf("unit %0d enable high %0d cycles after activity", u, high));
      end
    end

    // Held activity keeps the enable up, a gap of four cycles does too
    busy[3] = 1'b1;
    tick(20);
    busy[3] = 1'b0;
    tick(3);
    busy[3] = 1'b1;
    tick();
    busy[3] = 1'b0;
    for (int c = 0; c < 4; c++) begin
      if (!clk_en[3]) fail("enable dropped inside a short gap");
      tick();
    end
    tick(2);
    if (clk_en[3]) fail("enable stuck after activity");
  endtask

  task automatic test_random_activity(input int cycles, input int density);
    $display("[%0d] random activity, density %0d%%", cycle, density);
    for (int c = 0; c < cycles; c++) begin
      for (int u = 0; u < NumUnits; u++) begin
        busy[u] = ($urandom_range(99) < density);
        wake[u] = ($urandom_range(99) < density / 2);
      end
      tick();
    end
    idle_inputs();
    tick(6);
    if (clk_en != '0) fail("enables still up after idle");
  endtask

  task automatic test_test_enable();
    $display("[%0d] test enable", cycle);
    test_en = 1'b1;
    tick();
    if (clk_en != '1) fail("test enable did not force every enable");
    tick(10);
    test_en = 1'b0;
    tick(6);
    if (clk_en != '0) fail("enables up after test enable");
  endtask

  task automatic test_prescaler();
    int first;
    int second;
    logic [31:0] v;
    $display("[%0d] prescaler", cycle);
    rb_read(RegPrescale, v);
    if (v != 32'd479) fail($sformatf("prescaler reset value %0d", v));

    // Measure the tick period at the default and at two written values
    for (int pass = 0; pass < 3; pass++) begin
      int period;
      period = (pass == 0) ? 480 : (pass == 1) ? 10 : 1;
      if (pass == 1) rb_write(RegPrescale, 32'd9);
      if (pass == 2) rb_write(RegPrescale, 32'd0);
      while (!tb_tick) tick();
      tick();
      first = cycle;
      while (!tb_tick) tick();
      second = cycle;
      if (second - first + 1 != period) begin
        fail($sformatf("tick period %0d expected %0d", second - first + 1, period));
      end
    end
    rb_write(RegPrescale, 32'd479);
    rb_read(RegNow, v);
  endtask

  task automatic test_quiesce();
    logic [31:0] v;
    $display("[%0d] quiesce with busy units", cycle);
    busy = 10'b0010010001;
    quiesce_req = 1'b1;
    tick();
    if (!pm_ctl.stop_fetch) fail("stop_fetch not raised");
    tick(30);
    if (quiesce_ack) fail("acknowledged while busy");
    rb_read(RegStatus, v);
    if (v[1:0] != 2'b01) fail("status does not show quiescing");
    busy = '0;
    tick(3);
    if (!quiesce_ack) fail("no acknowledge once idle");

    // Completions posted while quiesced leave the acknowledge up
    busy[UnitCpl] = 1'b1;
    tick(5);
    busy = '0;
    if (!quiesce_ack) fail("acknowledge dropped");
    quiesce_req = 1'b0;
    tick();
    if (quiesce_ack || pm_ctl.stop_fetch) fail("quiesce did not end");

    $display("[%0d] quiesce with idle units", cycle);
    quiesce_req = 1'b1;
    tick(2);
    if (!quiesce_ack) fail("idle quiesce not acknowledged within two cycles");
    quiesce_req = 1'b0;
    tick(2);

    $display("[%0d] firmware quiesce", cycle);
    busy[UnitMedia] = 1'b1;
    rb_write(RegCtrl, 32'h1);
    tick(5);
    if (!pm_ctl.stop_fetch || quiesce_ack) fail("firmware quiesce");
    busy = '0;
    tick(4);
    if (!quiesce_ack) fail("firmware quiesce not acknowledged");
    rb_write(RegCtrl, 32'h0);
    tick(2);
    if (quiesce_ack) fail("firmware quiesce not released");
  endtask

  // Drain with a busy unit, firmware polls and acknowledges
  task automatic run_drain(input bit cc, input bit flr, input bit flr_late);
    logic [31:0] v;
    int guard;
    $display("[%0d] drain cc=%0b flr=%0b flr_late=%0b", cycle, cc, flr, flr_late);
    busy = 10'b1000100010;
    drain_req = cc;
    flr_req = flr & ~flr_late;
    tick();
    if (!pm_ctl.stop_fetch || !pm_ctl.drain) fail("drain not started");
    tick(20);
    if (flr_late) flr_req = 1'b1;
    tick(5);
    if (irq) fail("reset event while busy");
    busy  = '0;
    guard = 0;
    do begin
      rb_read(RegStatus, v);
      guard++;
      if (guard > DrainQuiet + 20) fail("reset event never raised");
    end while (!v[3]);
    if (v[4] != cc || v[5] != (flr | flr_late)) fail("reset reason");
    if (!irq) fail("irq not raised");
    tick(7);
    if (clr) fail("clear before acknowledge");
    rb_write(RegResetAck, 32'h1);
    if (!clr) fail("no clear after acknowledge");
    if (clk_en != '1) fail("clock not forced on for the clear");
    if (pm_ctl.flr != (flr | flr_late)) fail("flr flag at clear");
    tick();
    if (clr) fail("clear longer than one cycle");
    if (drain_done != cc) fail("drain_done pulse");
    if (cc) drain_req = 1'b0;
    tick();
    if (drain_done) fail("drain_done longer than one cycle");
    if (pm_ctl.drain) fail("drain flag after the clear");
    if (flr || flr_late) begin
      tick(5);
      if (!flr_done) fail("flr_done not held");
      flr_req = 1'b0;
      tick();
      if (flr_done) fail("flr_done after request fell");
    end
    tick(2);
    rb_read(RegStatus, v);
    if (v[2]) fail("still draining");
  endtask

  // Reset in the middle of a drain, then a window access at once
  task automatic test_reset_mid_drain();
    logic [31:0] v;
    $display("[%0d] reset during a drain", cycle);
    busy = '1;
    drain_req = 1'b1;
    quiesce_req = 1'b1;
    tick(10);
    busy = '0;
    tick(DrainQuiet + 5);
    if (!irq) fail("no reset event before reset");
    do_reset(3);
    drain_req = 1'b0;
    quiesce_req = 1'b0;

    // Access in the first cycle after reset
    rb_req.valid = 1'b1;
    rb_req.write = 1'b0;
    rb_req.addr = RegPrescale;
    rb_req.wstrb = '0;
    if (rb_rsp.ready) fail("window ready in the first cycle after reset");
    tick();
    if (!rb_rsp.ready) fail("window not ready after reset");
    tick();
    rb_req = '0;
    if (!rb_rsp.rvalid || rb_rsp.rdata != 32'd479) fail("first access after reset");
    if (irq || pm_ctl.drain || clr) fail("state survived reset");
    rb_read(RegStatus, v);
    if (v != 0) fail($sformatf("status after reset %h", v));
  endtask

  // Random requests, acknowledges and activity, all checked by the model
  task automatic test_random_mix(input int cycles);
    int unsigned clr0, flr0, done0, flr_done0, ack0, err0;
    $display("[%0d] random mix of %0d cycles", cycle, cycles);
    clr0 = n_clr;
    flr0 = n_flr_clr;
    done0 = n_drain_done;
    flr_done0 = n_flr_done;
    ack0 = n_ack;
    err0 = n_rb_err;
    for (int c = 0; c < cycles; c++) begin
      // Units are rarely busy in a drain, so that DrainQuiet idle cycles come
      for (int u = 0; u < NumUnits; u++) begin
        busy[u] = ($urandom_range(999) < (pm_ctl.drain ? 5 : 80));
        wake[u] = ($urandom_range(99) < 4);
      end
      if (drain_done) drain_req = 1'b0;
      else if (!drain_req && $urandom_range(299) == 0) drain_req = 1'b1;
      if (flr_done && $urandom_range(3) == 0) flr_req = 1'b0;
      else if (!flr_req && $urandom_range(999) == 0) flr_req = 1'b1;
      if ($urandom_range(199) == 0) quiesce_req = ~quiesce_req;
      test_en = ($urandom_range(499) == 0);
      rb_req  = '0;
      if ($urandom_range(3) == 0) begin
        rb_req.valid = 1'b1;
        rb_req.write = 1'($urandom_range(1));
        case ($urandom_range(
            9
        ))
          0, 1, 2: rb_req.addr = RegResetAck;
          3: rb_req.addr = RegCtrl;
          4: rb_req.addr = RegPrescale;
          5: rb_req.addr = 12'h0ff;
          default: rb_req.addr = 12'(4 * $urandom_range(7));
        endcase
        rb_req.wdata = (rb_req.addr == RegPrescale) ? 32'($urandom_range(20)) :
            32'($urandom_range(3));
        if (rb_req.addr == RegCtrl) rb_req.wdata = 32'($urandom_range(9) == 0);
        rb_req.wstrb = rb_req.write ? 4'($urandom_range(15)) : 4'h0;
      end
      tick();
    end
    idle_inputs();
    drain_req = 1'b0;
    flr_req = 1'b0;
    quiesce_req = 1'b0;
    test_en = 1'b0;
    $display(
        "[%0d] mix saw %0d clears (%0d FLR), %0d drain_done, %0d flr_done, %0d quiesce acks, %0d window errors",
        cycle, n_clr - clr0, n_flr_clr - flr0, n_drain_done - done0, n_flr_done - flr_done0,
        n_ack - ack0, n_rb_err - err0);
    if (n_clr - clr0 < 10 || n_flr_clr == flr0 || n_drain_done == done0 || n_flr_done == flr_done0 ||
        n_ack == ack0 || n_rb_err == err0) begin
      fail("random mix missed a case");
    end
  endtask

  initial begin
    logic [31:0] v;
    if (!$value$plusargs("seed=%d", v)) v = 32'd7;
    void'($urandom(v));
    $display("tb_kh_pm: seed %0d", v);
    cycle = 0;
    model_on = 1'b1;
    idle_inputs();
    test_en = 0;
    drain_req = 0;
    flr_req = 0;
    quiesce_req = 0;
    do_reset(4);

    rb_read(RegPrescale, v);
    if (v != 32'd479) fail("prescaler after reset");
    test_hysteresis();
    test_random_activity(3000, 30);
    test_random_activity(3000, 3);
    test_test_enable();
    test_prescaler();
    test_quiesce();
    run_drain(1'b1, 1'b0, 1'b0);
    run_drain(1'b0, 1'b1, 1'b0);
    run_drain(1'b1, 1'b0, 1'b1);
    quiesce_req = 1'b1;
    run_drain(1'b1, 1'b1, 1'b0);
    quiesce_req = 1'b0;
    test_reset_mid_drain();
    rb_write(RegPrescale, 32'd3);
    test_random_mix(40000);
    tick(10);
    $display("tb_kh_pm: %0d cycles, %0d errors", cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule

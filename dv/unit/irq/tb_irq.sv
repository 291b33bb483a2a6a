// kh_irq testbench

module tb_irq;
  import kh_pkg::*;

  localparam kh_cfg_t Cfg = kh_pkg::KhCfg;
  localparam int NumV = Cfg.vectors;
  localparam int TickCycles = 40;
  localparam int Watchdog = 400000;

  // Window offsets
  localparam logic [11:0] RegCoalesce = 12'h000;
  localparam logic [11:0] RegMsgCount = 12'h004;
  localparam logic [11:0] RegCdBase = 12'h010;
  localparam logic [11:0] RegStatus = 12'h040;
  localparam logic [11:0] RegEvent = 12'h044;
  localparam logic [11:0] RegEventPop = 12'h048;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic clr = 1'b0;
  logic busy;
  logic pending_open;
  kh_pm_ctl_t pm_ctl;
  kh_irq_evt_t evt;
  logic evt_valid;
  logic evt_ready;
  logic [StampW-1:0] tb_now;
  logic tb_tick;
  kh_msix_req_t mreq;
  kh_msix_rsp_t mrsp;
  logic msix_enable;
  logic func_mask;
  kh_msix_msg_t msg;
  logic msg_valid;
  logic msg_ready;
  kh_rb_req_t rb_req;
  kh_rb_rsp_t rb_rsp;
  logic irq;

  kh_irq #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clr_i           (clr),
      .busy_o          (busy),
      .pending_open_o  (pending_open),
      .pm_ctl_i        (pm_ctl),
      .irq_evt_i       (evt),
      .irq_evt_valid_i (evt_valid),
      .irq_evt_ready_o (evt_ready),
      .tb_now_i        (tb_now),
      .tb_tick_i       (tb_tick),
      .msix_req_i      (mreq),
      .msix_rsp_o      (mrsp),
      .msix_enable_i   (msix_enable),
      .msix_func_mask_i(func_mask),
      .msix_msg_o      (msg),
      .msix_valid_o    (msg_valid),
      .msix_ready_i    (msg_ready),
      .rb_req_i        (rb_req),
      .rb_rsp_o        (rb_rsp),
      .irq_o           (irq)
  );

  always #1 clk = ~clk;

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------

  typedef struct {
    longint accepted;
    int stamp;
  } evt_rec_t;

  // Table
  logic [63:0] tbl_addr[NumV];
  logic [31:0] tbl_data[NumV];
  bit tbl_mask[NumV];

  // Aggregation model without timers
  int thr;
  int time_ticks;
  bit cd[NumV];
  int count[NumV];
  int msgs_expected[NumV];
  int msgs_seen[NumV];
  int entries[NumV];
  int events_sent[NumV];
  evt_rec_t uncovered[NumV][$];

  // Time base and controls
  longint cycle;
  longint tick_cycle[longint];
  int ticks;
  bit ticking;
  bit check_deadline;
  bit send_on;
  int to_send;
  int vec_low;
  int vec_high;
  int msg_ready_pct;
  int max_wait;
  int total_msgs;
  int merged;
  int bad_sent;

  // Port-side view of the masks
  bit port_mask[NumV];
  bit offer_held;
  kh_msix_msg_t offer_msg;
  int held_taken;

  // --------------------------------------------------------------------------
  // Time base
  // --------------------------------------------------------------------------

  always @(negedge clk) begin
    tb_tick <= 1'b0;
    if (ticking && cycle % TickCycles == 0) begin
      tb_now  <= tb_now + 1'b1;
      tb_tick <= 1'b1;
      tick_cycle[longint'(tb_now)+1] = cycle;
      ticks++;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "tb_irq: watchdog at cycle %0d", cycle);
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  always @(negedge clk) begin
    if (!evt_valid && send_on && to_send > 0 && $urandom_range(3) == 0) begin
      int v;
      int lag;
      v = $urandom_range(vec_low, vec_high);
      lag = $urandom_range(0, 2);
      evt.vector = VecW'(v);
      evt.count = 4'($urandom_range(1, 8));
      evt.stamp = (int'(tb_now) >= lag) ? tb_now - StampW'(lag) : tb_now;
      evt_valid = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && evt_valid && evt_ready && int'(evt.vector) >= NumV) begin
      bad_sent++;
      evt_valid <= 1'b0;
    end else if (rst_n && evt_valid && evt_ready) begin
      int v;
      evt_rec_t r;
      v = int'(evt.vector);
      r.accepted = cycle;
      r.stamp = int'(evt.stamp);
      uncovered[v].push_back(r);
      entries[v] += int'(evt.count);
      events_sent[v]++;
      // Model without timers: fire at the threshold, never for vector 0 or a
      // vector with coalescing disabled
      count[v] += int'(evt.count);
      if (v == 0 || cd[v] || count[v] > thr) begin
        msgs_expected[v]++;
        count[v] = 0;
      end
      to_send--;
      evt_valid <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Messages
  // --------------------------------------------------------------------------

  always @(negedge clk) begin
    msg_ready <= $urandom_range(99) < msg_ready_pct;
  end

  always @(posedge clk) begin
    if (rst_n && msg_valid && msg_ready) begin
      int v;
      v = int'(msg.vector);
      if (v >= NumV) $fatal(1, "tb_irq: message for vector %0d", v);
      // An offer that started before its vector was masked is still taken
      if (offer_held && (port_mask[v] || func_mask || !msix_enable)) held_taken++;
      if (msg.addr != tbl_addr[v] || msg.data != tbl_data[v]) begin
        $fatal(1, "tb_irq: vector %0d message %h/%h, table has %h/%h", v, msg.addr, msg.data,
               tbl_addr[v], tbl_data[v]);
      end
      msgs_seen[v]++;
      total_msgs++;
      // The message covers the events that could have reached it
      while (uncovered[v].size() != 0 && uncovered[v][0].accepted <= cycle - 5) begin
        void'(uncovered[v].pop_front());
      end
    end
  end

  // Follow the masks as the port must see them
  // A vector control write acts from the cycle after the request is taken,
  // because kh_regs queues the write's B in that cycle. The function mask
  // and MSI-X enable act in the cycle they change.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < NumV; v++) port_mask[v] <= 1'b1;
    end else if (clr && pm_ctl.flr) begin
      for (int v = 0; v < NumV; v++) port_mask[v] <= 1'b1;
    end else if (mreq.valid && mrsp.ready && mreq.write && !mreq.pba &&
                 int'(mreq.addr[11:4]) < NumV && mreq.addr[3] && mreq.wstrb[4]) begin
      port_mask[int'(mreq.addr[11:4])] <= mreq.wdata[32];
    end
  end

  // Check that an offer starts only for an open vector and stays until taken
  always @(posedge clk) begin
    if (!rst_n || clr) begin
      offer_held <= 1'b0;
    end else begin
      if (offer_held && (!msg_valid || msg != offer_msg)) begin
        $fatal(1, "tb_irq: offer of vector %0d withdrawn or changed before it was taken",
               offer_msg.vector);
      end
      if (msg_valid && !offer_held && int'(msg.vector) < NumV &&
          (port_mask[int'(msg.vector)] || func_mask || !msix_enable)) begin
        $fatal(1, "tb_irq: offer of masked vector %0d started at cycle %0d", msg.vector, cycle);
      end
      offer_held <= msg_valid && !msg_ready;
      offer_msg  <= msg;
    end
  end

  // No entry waits past the aggregation time
  always @(posedge clk) begin
    if (check_deadline) begin
      for (int v = 0; v < NumV; v++) begin
        if (uncovered[v].size() != 0) begin
          longint due;
          longint key;
          key = longint'(uncovered[v][0].stamp + time_ticks - 1);
          if (time_ticks == 0) begin
            if (cycle - uncovered[v][0].accepted > max_wait) begin
              max_wait = int'(cycle - uncovered[v][0].accepted);
            end
            if (cycle > uncovered[v][0].accepted + 12 + (vec_high - vec_low + 1)) begin
              $fatal(1, "tb_irq: vector %0d entry waits with aggregation time 0", v);
            end
          end else if (tick_cycle.exists(key)) begin
            // Allow the pipeline and one message slot per vector in the test
            due = (tick_cycle[key] > uncovered[v][0].accepted) ? tick_cycle[key] :
                                                                 uncovered[v][0].accepted;
            if (cycle - due > max_wait) max_wait = int'(cycle - due);
            due = due + 12 + (vec_high - vec_low + 1);
            if (cycle > due) begin
              $fatal(1, "tb_irq: vector %0d entry of stamp %0d still waits at cycle %0d", v,
                     uncovered[v][0].stamp, cycle);
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Table access and window
  // --------------------------------------------------------------------------

  task automatic msix_access(input bit write, input bit pba, input logic [11:0] addr,
                             input logic [63:0] wdata, input logic [7:0] wstrb,
                             output logic [63:0] rdata);
    @(negedge clk);
    mreq.valid = 1'b1;
    mreq.write = write;
    mreq.pba   = pba;
    mreq.addr  = addr;
    mreq.wdata = wdata;
    mreq.wstrb = write ? wstrb : 8'h00;
    @(posedge clk);
    while (!mrsp.ready) @(posedge clk);
    @(negedge clk);
    mreq.valid = 1'b0;
    while (!mrsp.rvalid) @(negedge clk);
    rdata = mrsp.rdata;
  endtask

  // Write part of an entry and keep the model
  task automatic tbl_write(int v, bit qword, logic [63:0] wdata, logic [7:0] wstrb);
    logic [63:0] d;
    msix_access(1'b1, 1'b0, 12'(16 * v + 8 * qword), wdata, wstrb, d);
    model_write(v, qword, wdata, wstrb);
  endtask

  // Merge a table write into the model
  task automatic model_write(int v, bit qword, logic [63:0] wdata, logic [7:0] wstrb);
    if (v >= NumV) return;
    for (int b = 0; b < 8; b++) begin
      if (wstrb[b]) begin
        if (!qword) begin
          tbl_addr[v][8*b+:8] = wdata[8*b+:8];
        end else if (b < 4) begin
          tbl_data[v][8*b+:8] = wdata[8*b+:8];
        end else if (b == 4) begin
          tbl_mask[v] = wdata[32];
        end
      end
    end
    tbl_addr[v][1:0] = 2'b00;
  endtask

  // Issue one table request and clear the unit in the cycle delay after its take
  // busy must stay high until the answer. An FLR clear may drop the answer.
  task automatic clear_after_take(
      input bit write, input logic [11:0] addr, input logic [63:0] wdata, input logic [7:0] wstrb,
      input int delay, input bit flr, output bit answered, output logic [63:0] rdata);
    @(negedge clk);
    mreq.valid = 1'b1;
    mreq.write = write;
    mreq.pba   = 1'b0;
    mreq.addr  = addr;
    mreq.wdata = wdata;
    mreq.wstrb = write ? wstrb : 8'h00;
    @(posedge clk);
    while (!mrsp.ready) @(posedge clk);
    @(negedge clk);
    mreq.valid = 1'b0;
    answered = 1'b0;
    rdata = 'x;
    for (int k = 1; k <= 12 && !(answered && k > delay); k++) begin
      clr = (k == delay);
      pm_ctl.flr = (k == delay) && flr;
      if (mrsp.rvalid) begin
        if (answered) $fatal(1, "tb_irq: table request answered twice");
        answered = 1'b1;
        rdata = mrsp.rdata;
      end else if (flr && k > delay) begin
        break;
      end else if (!busy && !answered) begin
        $fatal(1, "tb_irq: busy low with a table request in flight, cycle %0d after the take", k);
      end
      @(negedge clk);
    end
    clr = 1'b0;
    pm_ctl.flr = 1'b0;
    if (!answered && !flr)
      $fatal(1, "tb_irq: table request not answered after a controller reset clear");
  endtask

  task automatic tbl_check(int v);
    logic [63:0] d;
    logic [63:0] want;
    msix_access(1'b0, 1'b0, 12'(16 * v), '0, '0, d);
    want = (v < NumV) ? tbl_addr[v] : '0;
    if (d != want) $fatal(1, "tb_irq: entry %0d address %h, expected %h", v, d, want);
    msix_access(1'b0, 1'b0, 12'(16 * v + 8), '0, '0, d);
    want = (v < NumV) ? {31'd0, tbl_mask[v], tbl_data[v]} : '0;
    if (d != want) $fatal(1, "tb_irq: entry %0d data and control %h, expected %h", v, d, want);
  endtask

  task automatic pba_bit(int v, output bit pending);
    logic [63:0] d;
    msix_access(1'b0, 1'b1, 12'(8 * (v / 64)), '0, '0, d);
    pending = d[v%64];
  endtask

  task automatic rb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                           output logic [31:0] rdata, output logic err);
    @(negedge clk);
    rb_req.valid = 1'b1;
    rb_req.write = write;
    rb_req.addr  = addr;
    rb_req.wdata = wdata;
    rb_req.wstrb = 4'hf;
    @(posedge clk);
    while (!rb_rsp.ready) @(posedge clk);
    @(negedge clk);
    rb_req.valid = 1'b0;
    while (!rb_rsp.rvalid) @(negedge clk);
    rdata = rb_rsp.rdata;
    err   = rb_rsp.err;
  endtask

  task automatic rb_write(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] d;
    logic err;
    rb_access(1'b1, addr, wdata, d, err);
    if (err) $fatal(1, "tb_irq: window write %h refused", addr);
  endtask

  task automatic set_coalesce(int threshold, int time_value);
    thr = threshold;
    time_ticks = time_value;
    rb_write(RegCoalesce, {1'b0, 15'(time_value), 8'd0, 8'(threshold)});
  endtask

  task automatic set_cd(int v, bit value);
    logic [31:0] d;
    logic err;
    cd[v] = value;
    d = '0;
    for (int b = 0; b < 32 && 32 * (v / 32) + b < NumV; b++) d[b] = cd[32*(v/32)+b];
    rb_write(RegCdBase + 12'(4 * (v / 32)), d);
  endtask

  // Start a phase from a controller reset clear, which keeps the table and
  // the settings but drops counts, timers and pending bits
  task automatic model_clear_counts();
    @(negedge clk);
    clr = 1'b1;
    @(negedge clk);
    clr = 1'b0;
    for (int v = 0; v < NumV; v++) begin
      count[v] = 0;
      msgs_expected[v] = 0;
      msgs_seen[v] = 0;
      entries[v] = 0;
      events_sent[v] = 0;
      uncovered[v].delete();
    end
  endtask

  task automatic fill_table();
    for (int v = 0; v < NumV; v++) begin
      tbl_write(v, 1'b0, {32'hfee0_0000 + 32'(v), $urandom}, 8'hff);
      tbl_write(v, 1'b1, {32'd0, $urandom}, 8'hff);
    end
  endtask

  task automatic wait_quiet();
    longint start;
    start = cycle;
    while (to_send > 0 || evt_valid || busy) begin
      @(negedge clk);
      if (cycle - start > 50000) $fatal(1, "tb_irq: traffic stalled");
    end
    repeat (5) @(negedge clk);
  endtask

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    evt_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int v = 0; v < NumV; v++) begin
      tbl_addr[v] = '0;
      tbl_data[v] = '0;
      tbl_mask[v] = 1'b1;
      cd[v] = 1'b0;
    end
    thr = 0;
    time_ticks = 0;
    model_clear_counts();
  endtask

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------

  task automatic table_phase();
    logic [63:0] d;
    $display("tb_irq: table and PBA access");
    for (int v = 0; v < NumV; v += 17) tbl_check(v);
    fill_table();
    for (int i = 0; i < 300; i++) begin
      int v;
      v = $urandom_range(NumV + 2);
      tbl_write(v, 1'($urandom), {$urandom, $urandom}, 8'($urandom));
      tbl_check($urandom_range(NumV + 2));
    end
    for (int v = 0; v < NumV; v++) tbl_check(v);
    for (int w = 0; w < 4; w++) begin
      msix_access(1'b0, 1'b1, 12'(8 * w), '0, '0, d);
      if (d != 0) $fatal(1, "tb_irq: PBA word %0d is %h at rest", w, d);
    end
    // Writes to the PBA are ignored
    msix_access(1'b1, 1'b1, 12'd0, '1, 8'hff, d);
    msix_access(1'b0, 1'b1, 12'd0, '0, '0, d);
    if (d != 0) $fatal(1, "tb_irq: PBA took a write");
  endtask

  // Unmask every vector with a known table
  task automatic open_all();
    for (int v = 0; v < NumV; v++) begin
      tbl_write(v, 1'b0, {32'hfee0_0000 + 32'(v), 32'(v) << 4}, 8'hff);
      tbl_write(v, 1'b1, {32'd0, 32'h4000 + 32'(v)}, 8'hff);
    end
  endtask

  task automatic threshold_phase(int threshold, int count_events);
    $display("tb_irq: threshold %0d entries, %0d events", threshold + 1, count_events);
    model_clear_counts();
    merged = 0;
    set_coalesce(threshold, 32000);
    set_cd(7, 1'b1);
    set_cd(100, 1'b1);
    vec_low  = 0;
    vec_high = 12;
    to_send  = count_events;
    send_on  = 1'b1;
    wait_quiet();
    send_on = 1'b0;
    // A fire that finds its message still waiting joins it, so a vector sends
    // at most one message per fire and every entry up to its last fire is
    // signalled
    for (int v = 0; v < NumV; v++) begin
      if (msgs_seen[v] > msgs_expected[v] || (msgs_expected[v] != 0 && msgs_seen[v] == 0)) begin
        $fatal(1, "tb_irq: vector %0d sent %0d messages for %0d fires", v, msgs_seen[v],
               msgs_expected[v]);
      end
      if (v != 0 && !cd[v] && threshold == 7 && msgs_seen[v] > entries[v] / 8) begin
        $fatal(1, "tb_irq: vector %0d sent %0d messages for %0d entries", v, msgs_seen[v],
               entries[v]);
      end
      if (count[v] == 0 && uncovered[v].size() != 0) begin
        $fatal(1, "tb_irq: vector %0d has entries past its last fire unsignalled", v);
      end
      merged += msgs_expected[v] - msgs_seen[v];
    end
    if (uncovered[0].size() != 0 || uncovered[7].size() != 0) begin
      $fatal(1, "tb_irq: an entry of a vector without aggregation was not signalled");
    end
    $display("tb_irq: %0d fires joined a waiting message", merged);
    set_cd(7, 1'b0);
    set_cd(100, 1'b0);
  endtask

  task automatic timer_phase(int time_value, int count_events);
    $display("tb_irq: aggregation time %0d ticks, %0d events", time_value, count_events);
    model_clear_counts();
    set_coalesce(255, time_value);
    vec_low = 1;
    vec_high = 20;
    max_wait = 0;
    check_deadline = 1'b1;
    to_send = count_events;
    send_on = 1'b1;
    wait_quiet();
    // Armed timers do not keep the unit busy: wait for them by time
    repeat ((time_value + 3) * TickCycles) @(negedge clk);
    send_on = 1'b0;
    for (int v = 1; v <= 20; v++) begin
      if (uncovered[v].size() != 0) $fatal(1, "tb_irq: vector %0d entries never signalled", v);
    end
    check_deadline = 1'b0;
    $display("tb_irq: longest wait past a deadline tick or an event %0d cycles", max_wait);
  endtask

  // Send one event by hand and return the cycle of its message
  task automatic one_event(int v, int count_entries, int lag, output longint msg_cycle);
    int msgs_before;
    msgs_before = msgs_seen[v];
    @(negedge clk);
    evt.vector = VecW'(v);
    evt.count  = 4'(count_entries);
    evt.stamp  = tb_now - StampW'(lag);
    evt_valid  = 1'b1;
    while (msgs_seen[v] == msgs_before) @(negedge clk);
    msg_cycle = cycle;
  endtask

  // Timer from the stamp: with TIME = 5 an entry whose AW was stamped at step
  // s is signalled at step s + 4, so a stamp two steps old waits two steps
  task automatic timer_exact_phase();
    longint sent;
    longint got;
    int stamp;
    $display("tb_irq: timer from the stamp");
    model_clear_counts();
    set_coalesce(255, 5);
    for (int lag = 0; lag <= 5; lag++) begin
      // Start just after a step so the stamp and the send share one step
      while (tb_tick !== 1'b1) @(negedge clk);
      repeat (2) @(negedge clk);
      stamp = int'(tb_now) - lag;
      sent  = cycle;
      one_event(9, 1, lag, got);
      if (lag >= 4) begin
        // The deadline has passed already, so the message leaves at once
        if (got - sent > 12)
          $fatal(1, "tb_irq: late event for lag %0d waited %0d cycles", lag, got - sent);
      end else begin
        if (!tick_cycle.exists(longint'(stamp + 4))) $fatal(1, "tb_irq: no step %0d", stamp + 4);
        if (got < tick_cycle[longint'(stamp+4)] || got > tick_cycle[longint'(stamp+4)] + 12) begin
          $fatal(1, "tb_irq: stamp %0d lag %0d message at cycle %0d, step %0d at cycle %0d", stamp,
                 lag, got, stamp + 4, tick_cycle[longint'(stamp+4)]);
        end
      end
    end
  endtask

  task automatic mask_phase();
    bit pending;
    logic [31:0] d;
    logic err;
    $display("tb_irq: masking and pending bits");
    model_clear_counts();
    set_coalesce(0, 32000);

    // Vector control mask
    tbl_write(5, 1'b1, {31'd0, 1'b1, tbl_data[5]}, 8'hf0);
    vec_low  = 5;
    vec_high = 5;
    to_send  = 3;
    send_on  = 1'b1;
    wait_quiet();
    if (msgs_seen[5] != 0) $fatal(1, "tb_irq: masked vector sent");
    pba_bit(5, pending);
    if (!pending) $fatal(1, "tb_irq: masked vector has no pending bit");
    if (pending_open) $fatal(1, "tb_irq: pending_open_o high with only a masked vector pending");
    tbl_write(5, 1'b1, {32'd0, tbl_data[5]}, 8'hf0);
    wait_quiet();
    if (msgs_seen[5] != 1) $fatal(1, "tb_irq: unmasked vector sent %0d messages", msgs_seen[5]);
    pba_bit(5, pending);
    if (pending) $fatal(1, "tb_irq: pending bit stays after the message");

    // Function mask, then MSI-X disabled
    for (int pass = 0; pass < 2; pass++) begin
      model_clear_counts();
      if (pass == 0) func_mask = 1'b1;
      else msix_enable = 1'b0;
      vec_low  = 60;
      vec_high = 70;
      to_send  = 40;
      wait_quiet();
      for (int v = 60; v <= 70; v++) begin
        pba_bit(v, pending);
        if (pending != (events_sent[v] != 0))
          $fatal(1, "tb_irq: vector %0d pending bit %0d", v, pending);
        if (msgs_seen[v] != 0) $fatal(1, "tb_irq: message while the function is masked");
      end
      // The function mask alone holds these bits back, and the unit is idle
      // once the last PBA read is answered
      repeat (2) @(negedge clk);
      if (!pending_open || busy)
        $fatal(1, "tb_irq: pending_open_o %0d busy_o %0d in pass %0d", pending_open, busy, pass);
      func_mask   = 1'b0;
      msix_enable = 1'b1;
      repeat (2 * TickCycles) @(negedge clk);
      wait_quiet();
      for (int v = 60; v <= 70; v++) begin
        if (msgs_seen[v] != (events_sent[v] != 0)) begin
          $fatal(1, "tb_irq: vector %0d sent %0d after unmask", v, msgs_seen[v]);
        end
      end
      if (pending_open) $fatal(1, "tb_irq: pending_open_o high after every pending message left");
    end
    send_on = 1'b0;
    rb_access(1'b0, RegMsgCount, '0, d, err);
    if (err || int'(d) != total_msgs)
      $fatal(1, "tb_irq: message count %0d, expected %0d", d, total_msgs);
  endtask

  // Masks that change while messages wait at a stalled port
  task automatic mask_race_phase();
    bit pending;
    int held_before;
    $display("tb_irq: masks changed under traffic with the port held back");
    model_clear_counts();
    set_coalesce(0, 32000);
    held_before = held_taken;
    msg_ready_pct = 25;
    vec_low = 20;
    vec_high = 27;
    to_send = 1500;
    send_on = 1'b1;
    while (to_send > 0) begin
      int v;
      int choice;
      logic [7:0] strobes;
      v = $urandom_range(vec_low, vec_high);
      choice = $urandom_range(3);
      strobes = ($urandom_range(1) != 0) ? 8'hf0 : 8'hff;
      unique case (choice)
        0, 1: tbl_write(v, 1'b1, {31'd0, 1'($urandom), tbl_data[v]}, strobes);
        2: begin
          @(negedge clk);
          func_mask = 1'b1;
          repeat ($urandom_range(1, 30)) @(negedge clk);
          func_mask = 1'b0;
        end
        default: begin
          @(negedge clk);
          msix_enable = 1'b0;
          repeat ($urandom_range(1, 30)) @(negedge clk);
          msix_enable = 1'b1;
        end
      endcase
      repeat ($urandom_range(0, 20)) @(negedge clk);
    end
    for (int w = vec_low; w <= vec_high; w++) tbl_write(w, 1'b1, {32'd0, tbl_data[w]}, 8'hf0);
    wait_quiet();
    send_on = 1'b0;
    msg_ready_pct = 70;
    for (int w = vec_low; w <= vec_high; w++) begin
      pba_bit(w, pending);
      if (pending) $fatal(1, "tb_irq: vector %0d still pending after the last unmask", w);
      if (msgs_seen[w] > msgs_expected[w] || msgs_seen[w] == 0)
        $fatal(
            1,
            "tb_irq: vector %0d sent %0d messages for %0d fires",
            w,
            msgs_seen[w],
            msgs_expected[w]
        );
      if (uncovered[w].size() != 0) $fatal(1, "tb_irq: vector %0d has entries never signalled", w);
    end
    $display("tb_irq: %0d offers taken after their vector was masked, each started before",
             held_taken - held_before);
  endtask

  // Send one event and return once it is taken
  task automatic send_event(int v);
    @(negedge clk);
    while (evt_valid) @(negedge clk);
    evt.vector = VecW'(v);
    evt.count  = 4'd1;
    evt.stamp  = tb_now;
    evt_valid  = 1'b1;
    while (evt_valid) @(negedge clk);
  endtask

  // Wait for a number of messages of one vector
  task automatic wait_messages(int v, int count_msgs, string what);
    longint start;
    start = cycle;
    while (msgs_seen[v] < count_msgs) begin
      @(negedge clk);
      if (cycle - start > 2000) $fatal(1, "tb_irq: no message for vector %0d %s", v, what);
    end
  endtask

  // Unmask a pending vector and give it new data in the same write
  // The message that the unmask releases must carry the data of that write.
  task automatic unmask_new_data_case();
    bit pending;
    logic [63:0] d;
    logic [31:0] new_data;
    int v;
    $display("tb_irq: unmask and new message data in one vector control write");
    model_clear_counts();
    set_coalesce(0, 32000);
    msg_ready_pct = 100;
    v = 11;
    tbl_write(v, 1'b1, {31'd0, 1'b1, tbl_data[v]}, 8'hf0);
    send_event(v);
    repeat (10) @(negedge clk);
    pba_bit(v, pending);
    if (!pending) $fatal(1, "tb_irq: masked vector %0d has no pending bit", v);

    // Write data and mask bit together, the model first
    new_data = tbl_data[v] ^ 32'h00a5_5a00;
    tbl_data[v] = new_data;
    tbl_mask[v] = 1'b0;
    $display("tb_irq: vector %0d unmasked with data %h at cycle %0d", v, new_data, cycle);
    msix_access(1'b1, 1'b0, 12'(16 * v + 8), {31'd0, 1'b0, new_data}, 8'hff, d);
    wait_messages(v, 1, "after its unmask");
    repeat (20) @(negedge clk);
    if (msgs_seen[v] != 1)
      $fatal(1, "tb_irq: vector %0d sent %0d messages on unmask", v, msgs_seen[v]);
  endtask

  // Mask a queued vector, rewrite its data and unmask it behind a held offer
  // The message waits behind the offer of another vector the whole time, so
  // it is never at the head while masked, and it must still leave with the
  // data that the table holds when it is sent.
  task automatic queued_new_data_case();
    bit pending;
    logic [31:0] new_data;
    int a;
    int b;
    longint start;
    $display("tb_irq: message data rewritten while its vector waits masked in the queue");
    model_clear_counts();
    set_coalesce(0, 32000);
    msg_ready_pct = 0;
    a = 12;
    b = 13;
    send_event(a);
    start = cycle;
    while (!(msg_valid && int'(msg.vector) == a)) begin
      @(negedge clk);
      if (cycle - start > 100) $fatal(1, "tb_irq: no offer for vector %0d", a);
    end
    send_event(b);
    repeat (10) @(negedge clk);
    if (!(msg_valid && int'(msg.vector) == a)) $fatal(1, "tb_irq: offer of vector %0d not held", a);

    // Mask, rewrite the data, unmask
    tbl_write(b, 1'b1, {31'd0, 1'b1, tbl_data[b]}, 8'hf0);
    new_data = tbl_data[b] ^ 32'h0f0f_0000;
    tbl_write(b, 1'b1, {32'd0, new_data}, 8'h0f);
    tbl_write(b, 1'b1, {31'd0, 1'b0, tbl_data[b]}, 8'hf0);
    $display("tb_irq: vector %0d rewritten to data %h while queued, port released at cycle %0d", b,
             new_data, cycle);

    // Release the port
    msg_ready_pct = 100;
    wait_messages(a, 1, "held at the port");
    wait_messages(b, 1, "after its unmask");
    repeat (20) @(negedge clk);
    pba_bit(b, pending);
    if (pending || msgs_seen[b] != 1)
      $fatal(1, "tb_irq: vector %0d sent %0d messages, pending %0d", b, msgs_seen[b], pending);
  endtask

  // Send one event for a vector beyond the table
  // Table requests taken 1 to 6 cycles before a clear
  // A controller reset clear keeps the table, so every write reaches it and
  // every read returns the entry. An FLR clear empties the table whatever
  // request it meets.
  task automatic clear_race_phase();
    bit answered;
    logic [63:0] d;
    logic [63:0] want;
    logic [63:0] wdata;
    logic [7:0] wstrb;
    bit qword;
    int v;
    int n_kept;
    $display("tb_irq: table requests at a clear");
    n_kept = 0;
    for (int kind = 0; kind < 4; kind++) begin
      for (int delay = 1; delay <= 6; delay++) begin
        v = 40 + 6 * kind + delay;
        tbl_write(v, 1'b1, {32'd1, 32'h5a00_0000 | 32'(v)}, 8'hff);
        wdata = {31'd0, 1'b0, 32'ha500_0000 | 32'(v)};
        qword = 1'b1;
        wstrb = 8'hff;
        if (kind == 1) wstrb = 8'h10;
        if (kind == 2) begin
          qword = 1'b0;
          wdata = {32'h0000_00fe, 32'hfee0_0000 | 32'(v << 4)};
        end
        if (kind == 3) begin
          clear_after_take(1'b0, 12'(16 * v + 8), '0, '0, delay, 1'b0, answered, d);
          want = {31'd0, tbl_mask[v], tbl_data[v]};
          if (d != want)
            $fatal(1, "tb_irq: read of entry %0d at a clear %h, expected %h", v, d, want);
        end else begin
          clear_after_take(1'b1, 12'(16 * v + 8 * qword), wdata, wstrb, delay, 1'b0, answered, d);
          model_write(v, qword, wdata, wstrb);
        end
        @(negedge clk);
        if (busy) $fatal(1, "tb_irq: busy after a table request and a clear");
        tbl_check(v);
        n_kept++;
      end
    end

    // Check that an FLR clear empties the table whatever request it meets
    for (int delay = 1; delay <= 6; delay++) begin
      v = 70 + delay;
      tbl_write(v, 1'b1, {32'd0, 32'h5a00_0000 | 32'(v)}, 8'hff);
      clear_after_take(1'b1, 12'(16 * v + 8), {32'd0, 32'ha500_0000 | 32'(v)}, 8'h0f, delay, 1'b1,
                       answered, d);
      for (int e = 0; e < NumV; e++) begin
        tbl_addr[e] = '0;
        tbl_data[e] = '0;
        tbl_mask[e] = 1'b1;
      end
      @(negedge clk);
      if (busy) $fatal(1, "tb_irq: busy after an FLR clear");
      tbl_check(v);
    end
    $display("tb_irq: %0d table requests kept over a controller reset clear", n_kept);
  endtask

  task automatic bad_event(int v);
    @(negedge clk);
    while (evt_valid) @(negedge clk);
    evt.vector = VecW'(v);
    evt.count  = 4'd1;
    evt.stamp  = tb_now;
    evt_valid  = 1'b1;
    while (evt_valid) @(negedge clk);
  endtask

  task automatic rb_read(input logic [11:0] addr, output logic [31:0] d);
    logic err;
    rb_access(1'b0, addr, '0, d, err);
    if (err) $fatal(1, "tb_irq: window read %h refused", addr);
  endtask

  // Events for vectors 129 and above reach firmware, not the message port
  task automatic bad_vector_phase();
    logic [31:0] d;
    int msgs_before;
    longint got;
    $display("tb_irq: events for vectors beyond the table");
    model_clear_counts();
    set_coalesce(0, 32000);
    msgs_before = total_msgs;
    if (irq) $fatal(1, "tb_irq: firmware interrupt before any bad event");
    rb_read(RegStatus, d);
    if (d != 0) $fatal(1, "tb_irq: STATUS %h before any bad event", d);
    rb_read(RegEvent, d);
    if (d != 0) $fatal(1, "tb_irq: EVENT %h before any bad event", d);

    // One event, read and popped
    bad_event(NumV);
    repeat (4) @(negedge clk);
    if (!irq) $fatal(1, "tb_irq: no firmware interrupt for vector %0d", NumV);
    rb_read(RegStatus, d);
    if (d != 32'h1) $fatal(1, "tb_irq: STATUS %h after one bad event", d);
    rb_read(RegEvent, d);
    if (d != {1'b1, 23'd0, 8'(NumV)}) $fatal(1, "tb_irq: EVENT %h, expected vector %0d", d, NumV);
    rb_write(RegEventPop, 32'd0);
    rb_read(RegEvent, d);
    if (d != 0) $fatal(1, "tb_irq: EVENT %h after the pop", d);
    @(negedge clk);
    if (irq) $fatal(1, "tb_irq: firmware interrupt stays after the pop");

    // A good event still signals its vector
    one_event(9, 1, 0, got);

    // Six events while firmware waits: the four oldest kept, then OVF
    for (int i = 0; i < 6; i++) bad_event(250 + i);
    repeat (4) @(negedge clk);
    rb_read(RegStatus, d);
    if (d != 32'h3) $fatal(1, "tb_irq: STATUS %h after six bad events", d);
    for (int i = 0; i < 4; i++) begin
      rb_read(RegEvent, d);
      if (d != {1'b1, 23'd0, 8'(250 + i)})
        $fatal(1, "tb_irq: EVENT %h, expected vector %0d", d, 250 + i);
      rb_write(RegEventPop, 32'd0);
    end
    rb_read(RegStatus, d);
    if (d != 32'h2) $fatal(1, "tb_irq: STATUS %h with only OVF left", d);
    @(negedge clk);
    if (!irq) $fatal(1, "tb_irq: firmware interrupt low while OVF is set");
    rb_write(RegStatus, 32'h2);
    rb_read(RegStatus, d);
    if (d != 0) $fatal(1, "tb_irq: STATUS %h after clearing OVF", d);
    @(negedge clk);
    if (irq) $fatal(1, "tb_irq: firmware interrupt with no event");
    if (total_msgs != msgs_before + 1)
      $fatal(1, "tb_irq: %0d messages around the bad events, expected 1", total_msgs - msgs_before);
    if (bad_sent != 7) $fatal(1, "tb_irq: %0d bad events taken, expected 7", bad_sent);

    // The event queue is emptied by a clear
    bad_event(NumV + 1);
    repeat (4) @(negedge clk);
    @(negedge clk);
    clr = 1'b1;
    @(negedge clk);
    clr = 1'b0;
    @(negedge clk);
    if (irq) $fatal(1, "tb_irq: firmware interrupt after a clear");
    rb_read(RegEvent, d);
    if (d != 0) $fatal(1, "tb_irq: EVENT %h after a clear", d);
  endtask

  int tb_seed;
  string tb_case;

  initial begin
    logic [63:0] d;
    // Pick the random stream, fixed unless +tb_seed is given
    tb_seed = 31;
    void'($value$plusargs("tb_seed=%d", tb_seed));
    $display("tb_irq: random seed %0d", tb_seed);
    void'($urandom(tb_seed));
    pm_ctl = '0;
    evt = '0;
    evt_valid = 1'b0;
    tb_now = 16'd5;
    tb_tick = 1'b0;
    mreq = '0;
    rb_req = '0;
    msix_enable = 1'b1;
    func_mask = 1'b0;
    cycle = 0;
    ticking = 1'b1;
    check_deadline = 1'b0;
    send_on = 1'b0;
    to_send = 0;
    msg_ready_pct = 70;
    total_msgs = 0;
    bad_sent = 0;

    #0.2 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    reset_all();

    // Run one named case alone
    if ($value$plusargs("tb_case=%s", tb_case)) begin
      open_all();
      if (tb_case == "unmask_new_data") unmask_new_data_case();
      else if (tb_case == "queued_new_data") queued_new_data_case();
      else $fatal(1, "tb_irq: unknown case %s", tb_case);
      $display("TEST PASSED");
      $finish;
    end else begin
      table_phase();
      open_all();
      threshold_phase(7, 3000);
      threshold_phase(0, 500);
      threshold_phase(3, 1500);
      msg_ready_pct = 95;
      timer_phase(4, 1500);
      timer_phase(0, 300);
      msg_ready_pct = 70;
      timer_exact_phase();
      mask_phase();
      mask_race_phase();
      bad_vector_phase();

      // Controller reset clear keeps the table, FLR clear empties it
      $display("tb_irq: controller reset and FLR clears");
      to_send  = 200;
      vec_low  = 0;
      vec_high = 30;
      set_coalesce(7, 10);
      send_on = 1'b1;
      repeat (300) @(negedge clk);
      send_on = 1'b0;
      @(negedge clk);
      evt_valid = 1'b0;
      clr = 1'b1;
      @(negedge clk);
      clr = 1'b0;
      @(negedge clk);
      if (busy) $fatal(1, "tb_irq: busy after clear");
      for (int v = 0; v < NumV; v += 9) tbl_check(v);
      @(negedge clk);
      clr = 1'b1;
      pm_ctl.flr = 1'b1;
      @(negedge clk);
      clr = 1'b0;
      pm_ctl.flr = 1'b0;
      for (int v = 0; v < NumV; v++) begin
        tbl_addr[v] = '0;
        tbl_data[v] = '0;
        tbl_mask[v] = 1'b1;
      end
      for (int v = 0; v < NumV; v += 5) tbl_check(v);
      clear_race_phase();

      // Reset in mid-traffic, then a table access in the first cycle after it
      $display("tb_irq: reset in mid-traffic");
      open_all();
      model_clear_counts();
      to_send  = 500;
      vec_low  = 0;
      vec_high = 40;
      send_on  = 1'b1;
      repeat (200) @(negedge clk);
      reset_all();
      send_on = 1'b0;
      to_send = 0;
      tbl_check(3);
      open_all();
      threshold_phase(7, 1000);

      // Idle: armed timers and pending bits of masked vectors keep nothing busy
      set_coalesce(200, 30000);
      vec_low  = 1;
      vec_high = 3;
      to_send  = 3;
      send_on  = 1'b1;
      wait_quiet();
      repeat (10) @(negedge clk);
      if (busy) $fatal(1, "tb_irq: busy while only timers run");

      $display("tb_irq: %0d messages over %0d ticks", total_msgs, ticks);
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule

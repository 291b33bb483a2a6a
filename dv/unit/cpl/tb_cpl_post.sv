// kh_cpl_post busy testbench

module tb_cpl_post;
  import kh_pkg::*;

  localparam kh_cfg_t Cfg = kh_pkg::KhCfg;
  localparam int Bursts = 16;
  localparam int BurstIdxW = $clog2(Bursts);
  localparam int MergeW = $clog2(Cfg.cpl_merge + 1);
  localparam int TagIdxW = $clog2(Cfg.num_tags);
  localparam int PfnLowW = 26;
  localparam int PfnHighW = PfnW - PfnLowW;
  localparam int NumBursts = 40;
  localparam int Watchdog = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic desc_valid;
  logic desc_ready;
  logic [$clog2(Bursts+1)-1:0] desc_free;
  logic [BurstIdxW-1:0] desc_burst;
  logic [QidW-1:0] desc_cqid;
  logic [MergeW-1:0] desc_count;
  logic [TagIdxW-1:0] desc_first_tag;
  logic [QptrW-1:0] desc_tail;
  logic walk_rd;
  logic [TagIdxW-1:0] walk_tag;
  logic [TagIdxW-1:0] next_rdata;
  logic walk_done;
  logic [QidW-1:0] walk_cqid;
  logic walk_more;
  logic [TagIdxW-1:0] walk_head;
  logic release_valid;
  logic [BurstIdxW-1:0] release_burst;
  logic halt;
  logic [QidW-1:0] halt_cqid;
  axi_wr_req_t axi_req;
  axi_wr_rsp_t axi_rsp;
  kh_tag_ret_t tag_ret;
  logic tag_ret_valid;
  logic tag_ret_ready;
  kh_tag_ret_t sq_ret;
  logic sq_ret_valid;
  logic sq_ret_ready;
  kh_irq_evt_t irq_evt;
  logic irq_evt_valid;
  logic irq_evt_ready;
  logic busy;

  kh_cpl_post #(
      .Cfg   (Cfg),
      .Bursts(Bursts)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clr_i           (1'b0),
      .desc_valid_i    (desc_valid),
      .desc_ready_o    (desc_ready),
      .desc_free_o     (desc_free),
      .desc_burst_i    (desc_burst),
      .desc_cqid_i     (desc_cqid),
      .desc_count_i    (desc_count),
      .desc_first_tag_i(desc_first_tag),
      .desc_more_i     (1'b0),
      .desc_tail_i     (desc_tail),
      .desc_phase_i    (1'b1),
      .desc_pfn_low_i  ('0),
      .desc_pfn_high_i ('0),
      .desc_vector_i   ('0),
      .desc_ien_i      (1'b1),
      .walk_rd_o       (walk_rd),
      .walk_tag_o      (walk_tag),
      .next_rdata_i    (next_rdata),
      .stage_dw0_i     ('0),
      .stage_sqhd_i    ('0),
      .stage_sqid_i    ('0),
      .stage_cid_i     ('0),
      .stage_status_i  ('0),
      .walk_done_o     (walk_done),
      .walk_cqid_o     (walk_cqid),
      .walk_more_o     (walk_more),
      .walk_head_o     (walk_head),
      .release_o       (release_valid),
      .release_burst_o (release_burst),
      .halt_o          (halt),
      .halt_cqid_o     (halt_cqid),
      .axi_wr_req_o    (axi_req),
      .axi_wr_rsp_i    (axi_rsp),
      .tb_now_i        ('0),
      .tag_ret_o       (tag_ret),
      .tag_ret_valid_o (tag_ret_valid),
      .tag_ret_ready_i (tag_ret_ready),
      .sq_ret_o        (sq_ret),
      .sq_ret_valid_o  (sq_ret_valid),
      .sq_ret_ready_i  (sq_ret_ready),
      .irq_evt_o       (irq_evt),
      .irq_evt_valid_o (irq_evt_valid),
      .irq_evt_ready_i (irq_evt_ready),
      .drop_valid_i    (1'b0),
      .drop_ready_o    (),
      .drop_tag_i      ('0),
      .drop_sqid_i     ('0),
      .busy_o          (busy)
  );

  always #5 clk = ~clk;

  // Link RAM model: each tag links to the next one, read with one cycle of latency
  always_ff @(posedge clk) begin
    if (walk_rd) begin
      next_rdata <= walk_tag + 1'b1;
    end
  end

  // Host model: AW and W always ready, one B per burst after its AW and last W,
  // answered in AW order
  int aw_seen;
  int wlast_seen;
  int b_sent;
  logic [HostIdW-1:0] aw_ids[$];

  assign axi_rsp.aw_ready = 1'b1;
  assign axi_rsp.w_ready  = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_seen <= 0;
      wlast_seen <= 0;
      b_sent <= 0;
      axi_rsp.b_valid <= 1'b0;
      aw_ids.delete();
    end else begin
      if (axi_req.aw_valid) begin
        aw_seen <= aw_seen + 1;
        aw_ids.push_back(axi_req.aw.id);
      end
      if (axi_req.w_valid && axi_req.w.last) begin
        wlast_seen <= wlast_seen + 1;
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        axi_rsp.b_valid <= 1'b0;
        b_sent <= b_sent + 1;
      end else if (!axi_rsp.b_valid && b_sent < aw_seen && b_sent < wlast_seen && $urandom_range(
              3
          ) == 0) begin
        axi_rsp.b_valid <= 1'b1;
        axi_rsp.b.id <= aw_ids[0];
        axi_rsp.b.resp <= AxiRespOkay;
        aw_ids.pop_front();
      end
    end
  end

  // Take returns and events with random backpressure
  always_ff @(posedge clk) begin
    tag_ret_ready <= $urandom_range(1) == 0;
    sq_ret_ready  <= $urandom_range(1) == 0;
    irq_evt_ready <= $urandom_range(1) == 0;
  end

  // Count the work held by the engine: entries of accepted bursts not yet
  // returned on both channels, and events not yet taken
  int entries_in;
  int tag_rets;
  int sq_rets;
  int events_in;
  int events_out;
  int cycle;
  bit outstanding;

  assign outstanding = (tag_rets != entries_in) || (sq_rets != entries_in) ||
      (events_out != events_in);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries_in <= 0;
      tag_rets <= 0;
      sq_rets <= 0;
      events_in <= 0;
      events_out <= 0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (desc_valid && desc_ready) begin
        entries_in <= entries_in + int'(desc_count);
        events_in  <= events_in + 1;
      end
      if (tag_ret_valid && tag_ret_ready) tag_rets <= tag_rets + 1;
      if (sq_ret_valid && sq_ret_ready) sq_rets <= sq_rets + 1;
      if (irq_evt_valid && irq_evt_ready) events_out <= events_out + 1;

      // Check busy against the work held
      if (outstanding && !busy) begin
        $fatal(1, "tb_cpl_post: busy_o low at cycle %0d with %0d of %0d entries returned", cycle,
               tag_rets, entries_in);
      end
      if (cycle > Watchdog) $fatal(1, "tb_cpl_post: watchdog at cycle %0d", cycle);
    end
  end

  // Offer one burst and wait until it is taken
  task automatic send(int burst, int cqid, int count, int tail);
    while (desc_free == 0) @(posedge clk);
    desc_valid <= 1'b1;
    desc_burst <= BurstIdxW'(burst);
    desc_cqid <= QidW'(cqid);
    desc_count <= MergeW'(count);
    desc_first_tag <= TagIdxW'(burst * 8);
    desc_tail <= QptrW'(tail);
    @(posedge clk);
    while (!desc_ready) @(posedge clk);
    desc_valid <= 1'b0;
    @(negedge clk);
  endtask

  initial begin
    desc_valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (busy) $fatal(1, "tb_cpl_post: busy_o high after reset");

    // Send lone bursts, each after the engine has gone idle
    $display("tb_cpl_post: lone bursts");
    for (int b = 0; b < 8; b++) begin
      send(b, b % 3, 1 + b % Cfg.cpl_merge, b);
      while (outstanding) @(posedge clk);
      repeat (3) @(posedge clk);
      if (busy) $fatal(1, "tb_cpl_post: busy_o high while idle after burst %0d", b);
    end

    // Send bursts back to back, one burst index per burst in flight
    $display("tb_cpl_post: back-to-back bursts");
    for (int b = 0; b < NumBursts; b++) begin
      send(b % Bursts, b % 5, 1 + $urandom_range(Cfg.cpl_merge - 1), $urandom_range(200));
      if (b % Bursts == Bursts - 1) begin
        while (outstanding) @(posedge clk);
      end
      repeat ($urandom_range(2)) @(posedge clk);
    end
    while (outstanding) @(posedge clk);
    repeat (3) @(posedge clk);
    if (busy) $fatal(1, "tb_cpl_post: busy_o high at the end");
    $display("tb_cpl_post: %0d entries returned", tag_rets);
    $display("TEST PASSED");
    $finish;
  end

  logic unused;
  assign unused = ^{walk_done, walk_cqid, walk_more, walk_head, release_valid, release_burst, halt,
                    halt_cqid, tag_ret, sq_ret, irq_evt, axi_req.w.data, axi_req.w.strb};

endmodule

// kh_sqarb_arb testbench

module tb_sqarb_arb;
  import kh_pkg::*;

  localparam kh_cfg_t Cfg = kh_pkg::KhCfg;
  localparam int NumQ = Cfg.num_queues;
  localparam int Cycles = 40000;
  localparam int WrrRounds = 100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clr = 1'b0;
  logic [NumQ-1:0] req;
  logic [NumQ-1:0][1:0] prio;
  logic wrr;
  logic [7:0] hpw;
  logic [7:0] mpw;
  logic [7:0] lpw;
  logic admin_en;
  logic io_en;
  logic gnt_valid;
  logic [QidW-1:0] gnt_qid;

  kh_sqarb_arb #(
      .Cfg(Cfg)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clr_i      (clr),
      .req_i      (req),
      .prio_i     (prio),
      .wrr_i      (wrr),
      .hpw_i      (hpw),
      .mpw_i      (mpw),
      .lpw_i      (lpw),
      .admin_en_i (admin_en),
      .io_en_i    (io_en),
      .gnt_valid_o(gnt_valid),
      .gnt_qid_o  (gnt_qid)
  );

  always #1 clk = ~clk;

  // Reference model: last winner per ring and credit per class
  int last_win[4];
  int credit[4];
  int grants_per_class[4];

  function automatic void model_reset();
    for (int c = 0; c < 4; c++) begin
      last_win[c] = -1;
      credit[c]   = 0;
    end
  endfunction

  function automatic int ring_of(int q);
    return wrr ? int'(prio[q]) : 0;
  endfunction

  function automatic int ring_pick(int c);
    for (int k = 1; k <= NumQ; k++) begin
      int q;
      q = (last_win[c] + k) % NumQ;
      if (last_win[c] < 0) q = k - 1;
      if (q != 0 && req[q] && ring_of(q) == c) return q;
    end
    return -1;
  endfunction

  // Expected grant for the current inputs; updates the model when told to
  task automatic model_step(output bit exp_valid, output int exp_qid);
    bit any  [4];
    int pick;
    exp_valid = 1'b0;
    exp_qid   = 0;
    for (int c = 0; c < 4; c++) any[c] = (ring_pick(c) >= 0);
    if (req[0] && admin_en) begin
      exp_valid = 1'b1;
      exp_qid   = 0;
      return;
    end
    if (!io_en) return;
    pick = -1;
    if (any[0]) pick = 0;
    else if (any[1] && credit[1] > 0) pick = 1;
    else if (any[2] && credit[2] > 0) pick = 2;
    else if (any[3] && credit[3] > 0) pick = 3;
    if (pick < 0) begin
      if (any[1] || any[2] || any[3]) begin
        credit[1] = int'(hpw) + 1;
        credit[2] = int'(mpw) + 1;
        credit[3] = int'(lpw) + 1;
      end
      return;
    end
    exp_valid = 1'b1;
    exp_qid = ring_pick(pick);
    last_win[pick] = exp_qid;
    if (pick != 0) credit[pick]--;
    grants_per_class[pick]++;
  endtask

  int seed = 7;
  int errors = 0;
  int granted = 0;

  task automatic drive_random(int density);
    for (int q = 0; q < NumQ; q++) begin
      req[q] = ($urandom_range(99) < density);
    end
    admin_en = ($urandom_range(9) != 0);
    io_en = ($urandom_range(9) != 0);
  endtask

  initial begin
    bit exp_valid;
    int exp_qid;
    void'($urandom(seed));
    req = '0;
    prio = '0;
    wrr = 1'b0;
    hpw = 8'd3;
    mpw = 8'd1;
    lpw = 8'd0;
    admin_en = 1'b0;
    io_en = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Random requests, classes and settings checked every cycle
    $display("tb_sqarb_arb: random phase, %0d cycles", Cycles);
    for (int q = 0; q < NumQ; q++) prio[q] = 2'($urandom_range(3));
    for (int cyc = 0; cyc < Cycles; cyc++) begin
      @(negedge clk);
      if (cyc % 5000 == 0) begin
        wrr = ~wrr;
        hpw = 8'($urandom_range(4));
        mpw = 8'($urandom_range(3));
        lpw = 8'($urandom_range(2));
        $display("tb_sqarb_arb: cycle %0d wrr=%0d weights %0d/%0d/%0d", cyc, wrr, hpw, mpw, lpw);
      end
      if (cyc == Cycles / 2) begin
        // Reset in the middle: the model starts again too
        rst_n = 1'b0;
        model_reset();
        @(negedge clk);
        rst_n = 1'b1;
      end
      drive_random((cyc % 3 == 0) ? 2 : 30);
      #0;
      model_step(exp_valid, exp_qid);
      #0.1;
      if (gnt_valid !== exp_valid || (exp_valid && int'(gnt_qid) != exp_qid)) begin
        $fatal(1, "tb_sqarb_arb: cycle %0d grant %0d/%0d, expected %0d/%0d", cyc, gnt_valid,
               gnt_qid, exp_valid, exp_qid);
      end
      if (gnt_valid) granted++;
    end

    // Weighted shares with every class backlogged
    $display("tb_sqarb_arb: weighted share phase");
    @(negedge clk);
    req   = '0;
    io_en = 1'b0;
    rst_n = 1'b0;
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    wrr   = 1'b1;
    hpw   = 8'd3;
    mpw   = 8'd1;
    lpw   = 8'd0;
    for (int q = 0; q < NumQ; q++) prio[q] = (q % 3 == 0) ? 2'd1 : (q % 3 == 1) ? 2'd2 : 2'd3;
    req = '1;
    req[0] = 1'b0;
    admin_en = 1'b1;
    io_en = 1'b1;
    for (int c = 0; c < 4; c++) grants_per_class[c] = 0;
    for (int cyc = 0; cyc < WrrRounds * 8; cyc++) begin
      #0;
      model_step(exp_valid, exp_qid);
      #0.1;
      if (gnt_valid !== exp_valid || (exp_valid && int'(gnt_qid) != exp_qid)) begin
        $fatal(1, "tb_sqarb_arb: weighted cycle %0d grant %0d/%0d, expected %0d/%0d", cyc,
               gnt_valid, gnt_qid, exp_valid, exp_qid);
      end
      @(negedge clk);
    end
    // Each round is one reload cycle and 4 + 2 + 1 grants
    $display("tb_sqarb_arb: grants high %0d medium %0d low %0d", grants_per_class[1],
             grants_per_class[2], grants_per_class[3]);
    if (grants_per_class[1] != 4 * WrrRounds || grants_per_class[2] != 2 * WrrRounds ||
        grants_per_class[3] != WrrRounds) begin
      $fatal(1, "tb_sqarb_arb: weighted shares wrong");
    end

    // Urgent starves the weighted classes
    $display("tb_sqarb_arb: urgent phase");
    prio[5] = 2'd0;
    for (int cyc = 0; cyc < 50; cyc++) begin
      @(negedge clk);
      #0.1;
      if (!gnt_valid || gnt_qid != 8'd5) $fatal(1, "tb_sqarb_arb: urgent SQ not first");
    end
    prio[5] = 2'd1;

    $display("tb_sqarb_arb: %0d grants checked", granted);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(4 * (Cycles + 10000));
    $fatal(1, "tb_sqarb_arb: watchdog");
  end

endmodule

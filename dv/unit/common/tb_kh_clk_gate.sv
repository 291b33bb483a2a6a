// kh_clk_gate testbench

module tb_kh_clk_gate;

  localparam int unsigned Cycles = 5000;
  localparam int unsigned MaxCycles = 20000;

  logic clk;
  logic en;
  logic test_en;
  logic gclk;
  bit expected;
  int unsigned cycles;
  int unsigned gated_edges;
  int unsigned clock_edges;
  int unsigned expected_edges;
  int unsigned changes_high;
  bit running;

  kh_clk_gate dut (
      .clk_i    (clk),
      .en_i     (en),
      .test_en_i(test_en),
      .clk_o    (gclk)
  );

  // Clock edges fall on multiples of 5 ns, enable changes never do
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    en = 1'b0;
    test_en = 1'b0;
    running = 1'b1;
    for (int unsigned i = 0; i < Cycles; i++) begin
      // Change the enables at a random point of each half period
      @(clk);
      #($urandom_range(3) + 1);
      if ($urandom_range(99) < 40) begin
        en = ~en;
        changes_high += clk;
      end
      if ($urandom_range(99) < 3) test_en = ~test_en;
    end
    running = 1'b0;
    #20;
    if (gated_edges != expected_edges)
      $fatal(1, "kh_clk_gate: %0d gated edges, expected %0d", gated_edges, expected_edges);
    if (changes_high < Cycles / 10)
      $fatal(1, "kh_clk_gate: only %0d enable changes while the clock was high", changes_high);
    $display("kh_clk_gate: %0d of %0d edges passed, %0d enable changes while the clock was high",
             gated_edges, clock_edges, changes_high);
    $display("TEST PASSED");
    $finish;
  end

  // The enable seen at a rising edge decides the whole high phase
  always @(posedge clk) begin
    expected = en | test_en;
    if (running) expected_edges += expected;
    if (running) clock_edges++;
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "watchdog: no finish after %0d cycles", MaxCycles);
  end

  always @(posedge gclk) begin
    if (running) gated_edges++;
  end

  // Check the gated clock one step after every change
  always @(clk or en or test_en) begin
    #0.001;
    if (gclk != (clk & expected))
      $fatal(
          1,
          "kh_clk_gate: gated clock %0b at %0t, clock %0b, edge enable %0b",
          gclk,
          $realtime,
          clk,
          expected
      );
  end

  // The gated clock moves only with the clock
  always @(gclk) begin
    if (running && ($time % 5) != 0) $fatal(1, "kh_clk_gate: gated clock moved at %0t", $realtime);
  end

endmodule

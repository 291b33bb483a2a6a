// kh_rst_sync testbench

module tb_kh_rst_sync;

  localparam int unsigned Resets = 400;
  localparam int unsigned MaxCycles = 40000;

  logic clk;
  logic rst_n;
  logic test_en;
  logic rst_sync_n;
  int unsigned edges_since_release;
  int unsigned cycles;
  int unsigned checks;
  int unsigned releases;

  kh_rst_sync dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .test_en_i(test_en),
      .rst_no   (rst_sync_n)
  );

  // Clock edges fall on multiples of 5 ns, reset changes never do
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count rising edges since the reset input was released
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_release <= 0;
    end else if (edges_since_release < 2) begin
      edges_since_release <= edges_since_release + 1;
    end
  end

  // Check the output one step after every change
  always @(clk or rst_n or test_en) begin
    bit expected;
    #0.001;
    expected = test_en ? rst_n : (rst_n && edges_since_release >= 2);
    if (rst_sync_n != expected)
      $fatal(1, "kh_rst_sync: output %0b at %0t, expected %0b", rst_sync_n, $realtime, expected);
    checks++;
  end

  initial begin
    rst_n   = 1'b0;
    test_en = 1'b0;
    #2;
    for (int unsigned i = 0; i < Resets; i++) begin
      // Hold reset for a short or a long time, then run
      #(5 * $urandom_range(30) + $urandom_range(3) + 1);
      rst_n = 1'b1;
      releases++;
      #($urandom_range(40) * 5 + $urandom_range(3) + 1);
      if ($urandom_range(99) < 10) test_en = ~test_en;
      #($urandom_range(3) * 5 + 2);
      rst_n = 1'b0;
    end
    #20;
    $display("kh_rst_sync: %0d resets, %0d checks", releases, checks);
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "watchdog: no finish after %0d cycles", MaxCycles);
  end

endmodule

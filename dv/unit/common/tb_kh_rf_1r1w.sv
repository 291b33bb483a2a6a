// kh_rf_1r1w testbench

module kh_rf_1r1w_bench #(
    parameter int unsigned Width  = 32,
    parameter int unsigned Depth  = 16,
    parameter int unsigned Cycles = 6000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic                 re;
  logic [AddrWidth-1:0] raddr;
  logic [    Width-1:0] rdata;
  logic                 we;
  logic [AddrWidth-1:0] waddr;
  logic [    Width-1:0] wdata;

  kh_rf_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  // Model contents and the read data that must show at the output
  logic [Width-1:0] model[Depth];
  bit written[Depth];
  bit expect_valid;
  logic [Width-1:0] expected;
  int unsigned reads_checked;
  int unsigned same_entry_checked;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  initial begin
    done_o = 1'b0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    expect_valid = 1'b0;
    @(posedge rst_ni);
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      // Check the read of the last edge
      if (expect_valid && rdata != expected)
        $fatal(1, "kh_rf_1r1w %0dx%0d: read %0h, expected %0h", Depth, Width, rdata, expected);

      // Fill first, then mix reads and writes, some of them on one entry
      we = (cycle < Depth) || ($urandom_range(99) < 50);
      waddr = (cycle < Depth) ? AddrWidth'(cycle) : AddrWidth'($urandom_range(Depth - 1));
      wdata = random_word();
      re = (cycle >= Depth) && ($urandom_range(99) < 70);
      raddr = ($urandom_range(99) < 25) ? waddr : AddrWidth'($urandom_range(Depth - 1));

      // The read sees the contents before this edge's write
      expect_valid = re && written[raddr];
      expected = model[raddr];
      reads_checked += int'(expect_valid);
      same_entry_checked += int'(expect_valid && we && raddr == waddr);
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end
    if (reads_checked < Cycles / 4 || same_entry_checked < Cycles / 40)
      $fatal(
          1,
          "kh_rf_1r1w %0dx%0d: only %0d reads, %0d of the written entry",
          Depth,
          Width,
          reads_checked,
          same_entry_checked
      );
    $display("kh_rf_1r1w %0dx%0d: %0d reads checked, %0d of the entry written in that cycle",
             Depth, Width, reads_checked, same_entry_checked);
    re = 1'b0;
    we = 1'b0;
    done_o = 1'b1;
  end

`ifdef SYNTHESIS
  // Enable only the addressed row of macros on each port
  if (Depth > 16) begin : g_select_check
    initial begin
      $display("kh_rf_1r1w %0dx%0d: %0d x %0d tiles of %0dx%0d macros", Depth, Width,
               dut.g_macro.Rows, dut.g_macro.Cols, dut.g_macro.Words, dut.g_macro.Bits);
    end

    always @(posedge clk_i) begin
      if (!$onehot0(dut.g_macro.row_re) || (!re && dut.g_macro.row_re != '0))
        $fatal(1, "kh_rf_1r1w %0dx%0d: read rows %0b", Depth, Width, dut.g_macro.row_re);
      if (!$onehot0(dut.g_macro.row_we) || (!we && dut.g_macro.row_we != '0))
        $fatal(1, "kh_rf_1r1w %0dx%0d: write rows %0b", Depth, Width, dut.g_macro.row_we);
    end
  end
`endif

endmodule

module tb_kh_rf_1r1w;

  localparam int unsigned MaxCycles = 20000;

  logic clk;
  logic rst_n;
  logic [5:0] done;
  int unsigned cycles;

  // Flops in every build, or macros of each kind under SYNTHESIS
  kh_rf_1r1w_bench #(
      .Width(8),
      .Depth(16)
  ) u_8x16 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[0])
  );
  kh_rf_1r1w_bench #(
      .Width(16),
      .Depth(129)
  ) u_16x129 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[1])
  );
  kh_rf_1r1w_bench #(
      .Width(60),
      .Depth(64)
  ) u_60x64 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[2])
  );
  kh_rf_1r1w_bench #(
      .Width(12),
      .Depth(512)
  ) u_12x512 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[3])
  );
  kh_rf_1r1w_bench #(
      .Width(100),
      .Depth(20)
  ) u_100x20 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[4])
  );
  kh_rf_1r1w_bench #(
      .Width(3),
      .Depth(5)
  ) u_3x5 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[5])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (&done);
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "watchdog: no finish after %0d cycles", MaxCycles);
  end

endmodule

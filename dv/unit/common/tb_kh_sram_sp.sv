// kh_sram_sp testbench

module kh_sram_sp_bench #(
    parameter int unsigned Width  = 32,
    parameter int unsigned Depth  = 16,
    parameter int unsigned Cycles = 6000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic                 en;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] rdata;

  kh_sram_sp #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk_i  (clk_i),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // Model contents and the read data that must show at the output
  logic [Width-1:0] model[Depth];
  bit written[Depth];
  bit expect_valid;
  logic [Width-1:0] expected;
  int unsigned reads_checked;
  int unsigned holds_checked;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  initial begin
    done_o = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expect_valid = 1'b0;
    @(posedge rst_ni);
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      // Check the result of the last edge
      if (expect_valid) begin
        if (rdata != expected)
          $fatal(1, "kh_sram_sp %0dx%0d: read %0h, expected %0h", Depth, Width, rdata, expected);
        if (!en) holds_checked++;
      end

      // Fill first, then mix reads, writes and idle cycles
      en = (cycle < Depth) || ($urandom_range(99) < 60);
      we = (cycle < Depth) || ($urandom_range(99) < 40);
      addr = (cycle < Depth) ? AddrWidth'(cycle) : AddrWidth'($urandom_range(Depth - 1));
      wdata = random_word();

      // Update the model for this edge
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
        expect_valid  = 1'b0;
      end else if (en) begin
        expect_valid = written[addr];
        expected = model[addr];
        reads_checked += written[addr];
      end
    end
    if (reads_checked < Cycles / 8)
      $fatal(1, "kh_sram_sp %0dx%0d: only %0d reads", Depth, Width, reads_checked);
    $display("kh_sram_sp %0dx%0d: %0d reads checked, read data held over %0d idle cycles", Depth,
             Width, reads_checked, holds_checked);
    en = 1'b0;
    done_o = 1'b1;
  end

`ifdef SYNTHESIS
  // Select only the addressed row of macros
  if (Width * Depth > 4096) begin : g_select_check
    initial begin
      $display("kh_sram_sp %0dx%0d: %0d x %0d tiles of %0dx%0d macros", Depth, Width,
               dut.g_macro.Rows, dut.g_macro.Cols, dut.g_macro.Words, dut.g_macro.Bits);
    end

    always @(posedge clk_i) begin
      if (!$onehot0(dut.g_macro.row_en) || (!en && dut.g_macro.row_en != '0))
        $fatal(1, "kh_sram_sp %0dx%0d: macro rows %0b selected", Depth, Width, dut.g_macro.row_en);
    end
  end
`endif

endmodule

module tb_kh_sram_sp;

  localparam int unsigned MaxCycles = 20000;

  logic clk;
  logic rst_n;
  logic [5:0] done;
  int unsigned cycles;

  // Flops in every build, or macros of each kind under SYNTHESIS
  kh_sram_sp_bench #(
      .Width(8),
      .Depth(16)
  ) u_8x16 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[0])
  );
  kh_sram_sp_bench #(
      .Width(13),
      .Depth(5)
  ) u_13x5 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[1])
  );
  kh_sram_sp_bench #(
      .Width(256),
      .Depth(512)
  ) u_256x512 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[2])
  );
  kh_sram_sp_bench #(
      .Width(100),
      .Depth(512)
  ) u_100x512 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[3])
  );
  kh_sram_sp_bench #(
      .Width(39),
      .Depth(300)
  ) u_39x300 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[4])
  );
  kh_sram_sp_bench #(
      .Width(39),
      .Depth(2048)
  ) u_39x2048 (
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

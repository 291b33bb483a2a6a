// kh_rr_arb testbench

module kh_rr_arb_bench #(
    parameter int unsigned N = 4,
    parameter int unsigned Cycles = 4000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;

  logic [       N-1:0] req;
  logic [       N-1:0] gnt;
  logic [IdxWidth-1:0] gnt_idx;
  logic                advance;

  kh_rr_arb #(
      .N(N)
  ) dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .advance_i(advance)
  );

  // Model pointer: the first index to look at
  int unsigned pointer;
  int unsigned grants  [N];
  int unsigned sweeps;

  function automatic int winner(logic [N-1:0] requests, int unsigned start);
    for (int unsigned k = 0; k < N; k++) begin
      int unsigned i;
      i = (start + k) % N;
      if (requests[i]) return int'(i);
    end
    return -1;
  endfunction

  // Draw a request pattern of a given density
  task automatic draw(int unsigned percent);
    for (int unsigned i = 0; i < N; i++) begin
      req[i] = ($urandom_range(99) < percent);
    end
  endtask

  initial begin
    done_o  = 1'b0;
    req     = '0;
    advance = 1'b0;
    pointer = 0;
    sweeps  = 0;
    @(posedge rst_ni);
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      int expected;
      @(negedge clk_i);

      // Mix dense, sparse, single and all-on patterns
      case ((cycle / 500) % 4)
        0: draw(50);
        1: draw(3);
        2: begin
          req = '0;
          req[$urandom_range(N-1)] = 1'b1;
        end
        default: req = '1;
      endcase
      advance = ($urandom_range(99) < 80);

      // Check the combinational grant
      #1;
      expected = winner(req, pointer);
      if (expected < 0) begin
        if (gnt != '0) $fatal(1, "kh_rr_arb N=%0d: grant %0h with no request", N, gnt);
      end else begin
        if (gnt != (N'(1) << expected) || gnt_idx != IdxWidth'(expected))
          $fatal(
              1,
              "kh_rr_arb N=%0d: grant %0h index %0d, expected index %0d (pointer %0d)",
              N,
              gnt,
              gnt_idx,
              expected,
              pointer
          );
        if (advance) begin
          grants[expected]++;
          pointer = (expected + 1) % N;
        end
      end
    end

    // Every input won under the all-on pattern
    for (int unsigned i = 0; i < N; i++) begin
      if (grants[i] == 0) $fatal(1, "kh_rr_arb N=%0d: input %0d never won", N, i);
    end
    $display("kh_rr_arb N=%0d: %0d cycles checked", N, Cycles);
    done_o = 1'b1;
  end

endmodule

module tb_kh_rr_arb;

  localparam int unsigned MaxCycles = 20000;

  logic clk;
  logic rst_n;
  logic [5:0] done;
  int unsigned cycles;

  kh_rr_arb_bench #(
      .N(1)
  ) u_n1 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[0])
  );
  kh_rr_arb_bench #(
      .N(2)
  ) u_n2 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[1])
  );
  kh_rr_arb_bench #(
      .N(3)
  ) u_n3 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[2])
  );
  kh_rr_arb_bench #(
      .N(8)
  ) u_n8 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[3])
  );
  kh_rr_arb_bench #(
      .N(17)
  ) u_n17 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[4])
  );
  kh_rr_arb_bench #(
      .N(129)
  ) u_n129 (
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

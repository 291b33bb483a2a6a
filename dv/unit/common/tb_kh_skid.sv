// kh_skid testbench

module kh_skid_bench #(
    parameter int unsigned Items = 4000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  typedef struct packed {
    logic [15:0] seq;
    logic [7:0]  tag;
  } item_t;

  // Two entries, the output register and the skid register
  localparam int unsigned Depth = 2;

  logic  clr;
  logic  in_valid;
  logic  in_ready;
  item_t in_data;
  logic  out_valid;
  logic  out_ready;
  item_t out_data;

  kh_skid #(
      .T(item_t)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  item_t model[$];
  int unsigned sent;
  int unsigned pushes;
  int unsigned pushes_seen;
  int unsigned received;
  int unsigned phase;
  int unsigned phase_cycles;
  int unsigned in_percent;
  int unsigned out_percent;
  int unsigned rate_moves;
  bit rate_checked;
  int unsigned full_seen;

  // Drive inputs between edges
  initial begin
    done_o = 1'b0;
    clr = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    sent = 0;
    pushes_seen = 0;
    phase = 0;
    phase_cycles = 0;
    in_percent = 90;
    out_percent = 90;
    @(posedge rst_ni);
    while (received < Items) begin
      @(negedge clk_i);

      // Change the traffic mix every 200 cycles
      phase_cycles++;
      if (phase_cycles == 200) begin
        phase_cycles = 0;
        phase = (phase + 1) % 5;
        case (phase)
          0: begin
            in_percent  = 90;
            out_percent = 90;
          end
          1: begin
            in_percent  = 95;
            out_percent = 20;
          end
          2: begin
            in_percent  = 20;
            out_percent = 95;
          end
          3: begin
            in_percent  = 100;
            out_percent = 100;
          end
          default: begin
            in_percent  = 50;
            out_percent = 50;
          end
        endcase
      end

      // Clear now and then, but not while the rate is measured
      clr = (phase != 3) && ($urandom_range(299) == 0);

      // Hold an item until it is taken, then offer the next
      if (in_valid && pushes != pushes_seen) begin
        in_valid = 1'b0;
        pushes_seen = pushes;
      end
      if (!in_valid && sent < Items && $urandom_range(99) < in_percent) begin
        in_valid = 1'b1;
        in_data.seq = sent[15:0];
        in_data.tag = 8'($urandom);
        sent++;
      end
      out_ready = ($urandom_range(99) < out_percent);
    end

    // Final checks
    @(negedge clk_i);
    if (model.size() != 0) $fatal(1, "kh_skid: %0d items left over", model.size());
    if (full_seen == 0) $fatal(1, "kh_skid: never filled");
    if (!rate_checked) $fatal(1, "kh_skid: rate never measured");
    $display("kh_skid: %0d items through, full in %0d cycles", received, full_seen);
    done_o = 1'b1;
  end

  // Ready stays low in reset and in the first cycle after it
  logic alive;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive <= 1'b0;
    else alive <= 1'b1;
  end

  // Check against the model at each edge
  always @(posedge clk_i) begin
    if (!rst_ni && in_ready) $fatal(1, "kh_skid: in_ready high in reset");
    if (rst_ni) begin
      if (out_valid != (model.size() != 0))
        $fatal(1, "kh_skid: out_valid %0b with %0d items", out_valid, model.size());
      if (in_ready != (model.size() < Depth && !clr && alive))
        $fatal(1, "kh_skid: in_ready %0b with %0d items", in_ready, model.size());
      if (model.size() == Depth) full_seen++;

      // Output side
      if (out_valid && out_ready) begin
        item_t expected;
        expected = model.pop_front();
        if (out_data != expected)
          $fatal(
              1,
              "kh_skid: got seq %0d tag %0h, expected seq %0d tag %0h",
              out_data.seq,
              out_data.tag,
              expected.seq,
              expected.tag
          );
        received++;
      end

      // Input side
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end

      // Items dropped by a clear are not expected any more
      if (clr) begin
        received += model.size();
        model.delete();
      end

      // Measure the rate once, which must be one item per cycle
      if (phase == 3 && !rate_checked) begin
        if (out_valid && out_ready) rate_moves++;
        if (phase_cycles == 199) begin
          if (rate_moves < 190) $fatal(1, "kh_skid: %0d transfers in 200 cycles", rate_moves);
          $display("kh_skid: %0d transfers in 200 cycles", rate_moves);
          rate_checked = 1'b1;
        end
      end
    end
  end

endmodule

module tb_kh_skid;

  localparam int unsigned MaxCycles = 100000;

  logic clk;
  logic rst_n;
  logic done;
  int unsigned cycles;

  kh_skid_bench u_bench (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (done);
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "watchdog: no finish after %0d cycles", MaxCycles);
  end

endmodule

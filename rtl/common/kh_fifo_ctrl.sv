// FIFO ring control

module kh_fifo_ctrl #(
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned RingDepth = Depth - 1,
    localparam int unsigned PtrWidth = (RingDepth > 1) ? $clog2(RingDepth) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clr_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic                  head_load_o,
    output logic                  head_from_ring_o,
    output logic                  ring_push_o,
    output logic [  PtrWidth-1:0] ring_wr_ptr_o,
    output logic [  PtrWidth-1:0] ring_rd_ptr_o,
    output logic [CountWidth-1:0] count_o
);

  // The head entry sits in the owner's output register and the rest in a ring behind it
  logic                  push;
  logic                  pop;
  logic                  head_free;
  logic                  ring_empty;
  logic                  ring_push;
  logic                  ring_pop;
  logic                  out_valid_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic                  full_q;
  logic [  PtrWidth-1:0] wr_ptr_q;
  logic [  PtrWidth-1:0] rd_ptr_q;

  // Handshakes
  // Ready is dropped during a clear so that no transfer is accepted and then lost.
  assign in_ready_o = ~full_q & ~clr_i;
  assign push = in_valid_i & in_ready_o;
  assign pop = out_valid_q & out_ready_i;
  assign head_free = ~out_valid_q | pop;

  // Entries behind the head exist only while the head is valid
  assign ring_pop = head_free & ~ring_empty;
  assign ring_push = push & ~(head_free & ring_empty);

  // Advance the ring pointers
  if (RingDepth == 0) begin : g_no_ring
    logic unused_pop;
    assign unused_pop = ring_pop;
    assign ring_empty = 1'b1;
    assign wr_ptr_q   = '0;
    assign rd_ptr_q   = '0;
  end else begin : g_ring
    assign ring_empty = (count_q < CountWidth'(2));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else if (clr_i) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (ring_push) begin
          wr_ptr_q <= (wr_ptr_q == PtrWidth'(RingDepth - 1)) ? '0 : wr_ptr_q + 1'b1;
        end
        if (ring_pop) begin
          rd_ptr_q <= (rd_ptr_q == PtrWidth'(RingDepth - 1)) ? '0 : rd_ptr_q + 1'b1;
        end
      end
    end
  end

  // Track the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (clr_i) begin
      out_valid_q <= 1'b0;
    end else if (head_free) begin
      out_valid_q <= ~ring_empty | push;
    end
  end

  // Count entries
  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      full_q  <= 1'b0;
    end else if (clr_i) begin
      count_q <= '0;
      full_q  <= 1'b0;
    end else begin
      count_q <= count_d;
      full_q  <= (count_d == CountWidth'(Depth));
    end
  end

  assign out_valid_o = out_valid_q;
  assign head_load_o = head_free & (~ring_empty | push);
  assign head_from_ring_o = ~ring_empty;
  assign ring_push_o = ring_push;
  assign ring_wr_ptr_o = wr_ptr_q;
  assign ring_rd_ptr_o = rd_ptr_q;
  assign count_o = count_q;

`ifndef SYNTHESIS
  // Parameters
  initial begin
    assert (Depth >= 1)
    else $fatal(1, "kh_fifo_ctrl: Depth must be at least 1");
  end

  // No overflow
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_q == (count_q == CountWidth'(Depth)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_q |-> !in_ready_o);

  // No underflow
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q == (count_q != '0));
`endif

endmodule

// MSI-X message queue

module kh_irq_msgq #(
    parameter type msg_t = kh_pkg::kh_msix_msg_t,
    parameter int unsigned Depth = 4,
    parameter int unsigned VecIdxW = 8,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Loaded messages
    input  logic in_valid_i,
    output logic in_ready_o,
    input  msg_t in_msg_i,
    input  logic in_stale_i,

    // Table write of a vector's address or data
    input logic               touch_i,
    input logic [VecIdxW-1:0] touch_vector_i,

    // Head
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output msg_t              out_msg_o,
    output logic              out_stale_o,
    output logic [CountW-1:0] count_o
);

  // The head sits in its own register and the rest in a ring behind it
  localparam int unsigned RingDepth = Depth - 1;
  localparam int unsigned PtrW = (RingDepth > 1) ? $clog2(RingDepth) : 1;

  logic push;
  logic pop;
  logic head_free;
  logic head_load;
  logic ring_empty;
  logic ring_push;
  logic ring_pop;
  logic in_mark;
  logic head_mark;
  logic [RingDepth-1:0] ring_mark;
  msg_t ring_q[RingDepth];
  logic [RingDepth-1:0] ring_stale_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic out_valid_q;
  msg_t out_msg_q;
  logic out_stale_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic full_q;

  // Handshakes
  assign in_ready_o = !full_q && !clr_i;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_q && out_ready_i;
  assign head_free = !out_valid_q || pop;
  assign ring_empty = count_q < CountW'(2);
  assign head_load = head_free && (!ring_empty || push);
  assign ring_pop = head_free && !ring_empty;
  assign ring_push = push && !(head_free && ring_empty);

  // Mark messages read before a table write of their vector
  assign in_mark = in_stale_i || (touch_i && VecIdxW'(in_msg_i.vector) == touch_vector_i);
  assign head_mark = touch_i && VecIdxW'(out_msg_q.vector) == touch_vector_i;
  for (genvar i = 0; i < int'(RingDepth); i++) begin : g_mark
    assign ring_mark[i] = touch_i && VecIdxW'(ring_q[i].vector) == touch_vector_i;
  end

  // Advance the ring pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else if (clr_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (ring_push) begin
        wr_ptr_q <= (wr_ptr_q == PtrW'(RingDepth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (ring_pop) begin
        rd_ptr_q <= (rd_ptr_q == PtrW'(RingDepth - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
    end
  end

  // Store ring entries
  always_ff @(posedge clk_i) begin
    if (ring_push) begin
      ring_q[wr_ptr_q] <= in_msg_i;
    end
  end

  // Keep the stale marks of ring entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_stale_q <= '0;
    end else begin
      ring_stale_q <= ring_stale_q | ring_mark;
      if (ring_push) begin
        ring_stale_q[wr_ptr_q] <= in_mark;
      end
    end
  end

  // Load the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_stale_q <= 1'b0;
    end else if (clr_i) begin
      out_valid_q <= 1'b0;
      out_stale_q <= 1'b0;
    end else if (head_load) begin
      out_valid_q <= 1'b1;
      out_stale_q <= ring_empty ? in_mark : (ring_stale_q[rd_ptr_q] || ring_mark[rd_ptr_q]);
    end else if (head_free) begin
      out_valid_q <= 1'b0;
      out_stale_q <= 1'b0;
    end else begin
      out_stale_q <= out_stale_q || head_mark;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      out_msg_q <= ring_empty ? in_msg_i : ring_q[rd_ptr_q];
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
      full_q  <= count_d == CountW'(Depth);
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_msg_o   = out_msg_q;
  assign out_stale_o = out_stale_q;
  assign count_o     = count_q;

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "kh_irq_msgq: Depth must be at least 2");
  end

  // No overflow or underflow
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_q == (count_q == CountW'(Depth)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q == (count_q != '0));

  // The head stays until it is taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_msg_o
  ));

  // A stale mark is never lost while its message waits
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    out_valid_o && out_stale_o && !out_ready_i |=> out_stale_o);

  // A touched head is stale from the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    out_valid_o && head_mark && !out_ready_i |=> out_stale_o);
`endif

endmodule

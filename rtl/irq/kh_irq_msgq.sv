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

  localparam int unsigned RingDepth = Depth - 1;
  localparam int unsigned PtrW = (RingDepth > 1) ? $clog2(RingDepth) : 1;

  logic head_load;
  logic head_from_ring;
  logic ring_push;
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;
  logic in_mark;
  logic head_mark;
  logic [RingDepth-1:0] ring_mark;
  msg_t ring_q[RingDepth];
  logic [RingDepth-1:0] ring_stale_q;
  msg_t out_msg_q;
  logic out_stale_q;

  // Ring control, as in kh_fifo
  // The entries stay here because a table write marks every stored message of
  // its vector in place, which kh_fifo does not give access to.
  kh_fifo_ctrl #(
      .Depth(Depth)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
      .in_valid_i      (in_valid_i),
      .in_ready_o      (in_ready_o),
      .out_valid_o     (out_valid_o),
      .out_ready_i     (out_ready_i),
      .head_load_o     (head_load),
      .head_from_ring_o(head_from_ring),
      .ring_push_o     (ring_push),
      .ring_wr_ptr_o   (wr_ptr),
      .ring_rd_ptr_o   (rd_ptr),
      .count_o         (count_o)
  );

  // Mark messages read before a table write of their vector
  assign in_mark   = in_stale_i || (touch_i && VecIdxW'(in_msg_i.vector) == touch_vector_i);
  assign head_mark = touch_i && VecIdxW'(out_msg_q.vector) == touch_vector_i;
  for (genvar i = 0; i < int'(RingDepth); i++) begin : g_mark
    assign ring_mark[i] = touch_i && VecIdxW'(ring_q[i].vector) == touch_vector_i;
  end

  // Store ring entries
  always_ff @(posedge clk_i) begin
    if (ring_push) begin
      ring_q[wr_ptr] <= in_msg_i;
    end
  end

  // Keep the stale marks of ring entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_stale_q <= '0;
    end else begin
      ring_stale_q <= ring_stale_q | ring_mark;
      if (ring_push) begin
        ring_stale_q[wr_ptr] <= in_mark;
      end
    end
  end

  // Load the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_stale_q <= 1'b0;
    end else if (clr_i) begin
      out_stale_q <= 1'b0;
    end else if (head_load) begin
      out_stale_q <= head_from_ring ? (ring_stale_q[rd_ptr] || ring_mark[rd_ptr]) : in_mark;
    end else if (!out_valid_o || out_ready_i) begin
      out_stale_q <= 1'b0;
    end else begin
      out_stale_q <= out_stale_q || head_mark;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      out_msg_q <= head_from_ring ? ring_q[rd_ptr] : in_msg_i;
    end
  end

  assign out_msg_o   = out_msg_q;
  assign out_stale_o = out_stale_q;

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "kh_irq_msgq: Depth must be at least 2");
  end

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

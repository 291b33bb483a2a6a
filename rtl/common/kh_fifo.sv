// Flop FIFO

module kh_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clr_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  T                      in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output T                      out_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned RingDepth = Depth - 1;
  localparam int unsigned PtrWidth = (RingDepth > 1) ? $clog2(RingDepth) : 1;

  logic                head_load;
  logic                head_from_ring;
  logic                ring_push;
  logic [PtrWidth-1:0] ring_wr_ptr;
  logic [PtrWidth-1:0] ring_rd_ptr;
  T                    ring_data;
  T                    out_data_q;

  // Ring control, shared with the other queues of the design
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
      .ring_wr_ptr_o   (ring_wr_ptr),
      .ring_rd_ptr_o   (ring_rd_ptr),
      .count_o         (count_o)
  );

  // Store entries behind the head
  if (RingDepth == 0) begin : g_no_ring
    logic unused_ring;
    assign unused_ring = ^{ring_push, ring_wr_ptr, ring_rd_ptr};
    assign ring_data   = in_data_i;
  end else begin : g_ring
    T ring_q[RingDepth];

    always_ff @(posedge clk_i) begin
      if (ring_push) begin
        ring_q[ring_wr_ptr] <= in_data_i;
      end
    end

    assign ring_data = ring_q[ring_rd_ptr];
  end

  // Load the head
  always_ff @(posedge clk_i) begin
    if (head_load) begin
      out_data_q <= head_from_ring ? ring_data : in_data_i;
    end
  end

  assign out_data_o = out_data_q;

`ifndef SYNTHESIS
  // Output held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));

  // Input held by the sender until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ));
`endif

endmodule

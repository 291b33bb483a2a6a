// Buffer read return queue

module kh_buf_retq #(
    parameter  int unsigned Width = 272,
    parameter  int unsigned Depth = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Returns, never refused because space is reserved before the read
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,

    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o,
    output logic             busy_o
);

  localparam int unsigned OutDepth = 2;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  logic [AddrW-1:0] wptr_q;
  logic [AddrW-1:0] rptr_q;
  logic [CountW-1:0] stored_q;
  logic read_q;
  logic [Width-1:0] rf_rdata;
  logic out_in_ready;
  logic [OutCountW-1:0] out_count;
  logic pop;
  logic bypass;
  logic rf_we;
  logic rf_re;
  logic out_push;
  logic [Width-1:0] out_push_data;

  assign pop = out_valid_o && out_ready_i;

  // Pass a return straight to the output while nothing waits in the file
  assign bypass = in_valid_i && (stored_q == '0) && !read_q && out_in_ready;
  assign rf_we = in_valid_i && !bypass;

  // Read ahead while the output has room for the data in flight
  assign rf_re = (stored_q != '0) && !clr_i &&
      ((32'(out_count) + 32'(read_q)) < (OutDepth + 32'(pop)));

  assign out_push = read_q || bypass;
  assign out_push_data = read_q ? rf_rdata : in_data_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q   <= '0;
      rptr_q   <= '0;
      stored_q <= '0;
      read_q   <= 1'b0;
    end else if (clr_i) begin
      wptr_q   <= '0;
      rptr_q   <= '0;
      stored_q <= '0;
      read_q   <= 1'b0;
    end else begin
      read_q <= rf_re;
      if (rf_we) begin
        wptr_q <= wptr_q + 1'b1;
      end
      if (rf_re) begin
        rptr_q <= rptr_q + 1'b1;
      end
      if (rf_we != rf_re) begin
        stored_q <= rf_we ? stored_q + 1'b1 : stored_q - 1'b1;
      end
    end
  end

  kh_rf_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_rf (
      .clk_i  (clk_i),
      .re_i   (rf_re),
      .raddr_i(rptr_q),
      .rdata_o(rf_rdata),
      .we_i   (rf_we && !clr_i),
      .waddr_i(wptr_q),
      .wdata_i(in_data_i)
  );

  kh_fifo #(
      .T    (logic [Width-1:0]),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_push_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (out_count)
  );

  assign busy_o = out_valid_o || (stored_q != '0) || read_q;

`ifndef SYNTHESIS
  // The file never overflows, and data read from it always finds room
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) rf_we |-> 32'(stored_q) < Depth)
  else $error("return queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) read_q |-> out_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) read_q |-> !bypass);
`endif

  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : g_depth_check
    $error("kh_buf_retq: depth %0d must be a power of two", Depth);
  end

endmodule

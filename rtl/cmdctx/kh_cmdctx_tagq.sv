// Tag order queue

module kh_cmdctx_tagq #(
    parameter type T = logic [8:0],
    parameter int unsigned Depth = 512,
    localparam int unsigned PtrW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Push, never refused
    input logic push_i,
    input T     push_data_i,

    // Head
    output logic head_valid_o,
    output T     head_o,
    input  logic pop_i,

    output logic empty_o
);

  localparam int unsigned Width = $bits(T);

  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] ram_count_q;
  logic              head_valid_q;
  T                  head_q;
  logic              rd_q;
  logic              head_free;
  logic              bypass;
  logic              ram_push;
  logic              ram_read;
  logic [ Width-1:0] rdata;

  // Route the push
  // A push into an empty queue with no read in flight goes straight to the head.
  // Otherwise it is written to the register file, and the head is read from
  // there when it is free. The file is read only while it holds an entry
  // written in an earlier cycle, so a read never meets the write of its entry.
  assign head_free = !head_valid_q || pop_i;
  assign bypass = push_i && head_free && !rd_q && (ram_count_q == '0);
  assign ram_push = push_i && !bypass;
  assign ram_read = head_free && !rd_q && (ram_count_q != '0) && !clr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_count_q  <= '0;
      head_valid_q <= 1'b0;
      rd_q         <= 1'b0;
    end else if (clr_i) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_count_q  <= '0;
      head_valid_q <= 1'b0;
      rd_q         <= 1'b0;
    end else begin
      rd_q <= ram_read;
      if (ram_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + CountW'(ram_push) - CountW'(ram_read);
      if (rd_q || bypass) begin
        head_valid_q <= 1'b1;
      end else if (pop_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // Capture the head in the cycle after its read
  always_ff @(posedge clk_i) begin
    if (rd_q) begin
      head_q <= T'(rdata);
    end else if (bypass) begin
      head_q <= push_data_i;
    end
  end

  kh_rf_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(rdata),
      .we_i   (ram_push),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i)
  );

  assign head_valid_o = head_valid_q;
  assign head_o = head_q;
  assign empty_o = !head_valid_q && !rd_q && (ram_count_q == '0);

`ifndef SYNTHESIS
  // Pushes always find room
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_push |-> 32'(ram_count_q) < Depth);

  // Pop only a valid head, and never across a clear
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_q && !clr_i);

  // No push during a clear
  assert property (@(posedge clk_i) disable iff (!rst_ni) clr_i |-> !push_i);

  // A read never addresses the entry written in the same cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_read && ram_push |-> rd_ptr_q != wr_ptr_q);

  // A read is in flight only into a free head
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_q |-> !head_valid_q);

  // The head is the oldest entry
  T shadow_q[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q.delete();
    end else if (clr_i) begin
      shadow_q.delete();
    end else begin
      if (pop_i) void'(shadow_q.pop_front());
      if (push_i) shadow_q.push_back(push_data_i);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    head_valid_q |-> shadow_q.size() > 0 && head_q == shadow_q[0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    empty_o == (shadow_q.size() == 0));

  // Head held until popped
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    head_valid_q && !pop_i |=> head_valid_q && $stable(
      head_q
  ));
`endif

endmodule

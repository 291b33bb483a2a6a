// Stream segment queues

module kh_dmard_segq #(
    parameter type T = logic,
    parameter int unsigned NumStreams = 8,
    parameter int unsigned Depth = 8,
    localparam int unsigned StreamW = $clog2(NumStreams),
    localparam int unsigned RfDepth = Depth - 1,
    localparam int unsigned PtrW = (RfDepth > 1) ? $clog2(RfDepth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  clr_i,
    input logic [NumStreams-1:0] stream_clr_i,

    // Push
    input  logic                  push_i,
    input  logic [   StreamW-1:0] push_stream_i,
    input  T                      push_data_i,
    output logic [NumStreams-1:0] room_o,

    // Heads
    output logic [NumStreams-1:0] head_valid_o,
    output T     [NumStreams-1:0] head_o,
    input  logic [NumStreams-1:0] pop_i,
    output logic [NumStreams-1:0] refill_o
);

  logic [NumStreams-1:0]             head_valid_q;
  T     [NumStreams-1:0]             head_q;
  logic [NumStreams-1:0][CountW-1:0] rf_count_q;
  logic [NumStreams-1:0][  PtrW-1:0] wr_ptr_q;
  logic [NumStreams-1:0][  PtrW-1:0] rd_ptr_q;
  logic                              refill_q;
  logic [   StreamW-1:0]             refill_stream_q;
  logic [NumStreams-1:0]             refill_mine;
  logic [NumStreams-1:0]             push_mine;
  logic [NumStreams-1:0]             to_head;
  logic [NumStreams-1:0]             to_rf;
  logic [NumStreams-1:0]             fetch;
  logic                              rf_we;
  logic                              rf_re;
  logic [   StreamW-1:0]             pop_stream;
  T                                  rf_rdata;

  // Find the popped stream
  always_comb begin
    pop_stream = '0;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (pop_i[s]) begin
        pop_stream = StreamW'(s);
      end
    end
  end

  // Steer each push to the head register or the file
  for (genvar s = 0; s < NumStreams; s++) begin : g_steer
    assign refill_mine[s] = refill_q & (refill_stream_q == StreamW'(s));
    assign push_mine[s] = push_i & (push_stream_i == StreamW'(s));
    assign to_head[s] = push_mine[s] & (~head_valid_q[s] | pop_i[s]) & (rf_count_q[s] == '0) &
                        ~refill_mine[s];
    assign to_rf[s] = push_mine[s] & ~to_head[s];
    assign fetch[s] = pop_i[s] & (rf_count_q[s] != '0);
    assign room_o[s] = (CountW'(head_valid_q[s]) + CountW'(refill_mine[s]) + rf_count_q[s]) <
                       CountW'(Depth);
    assign refill_o[s] = refill_mine[s];
  end

  assign rf_we = |to_rf;
  assign rf_re = |fetch;

  kh_rf_1r1w #(
      .Width($bits(T)),
      .Depth(NumStreams * (2 ** PtrW))
  ) u_rf (
      .clk_i  (clk_i),
      .re_i   (rf_re),
      .raddr_i({pop_stream, rd_ptr_q[pop_stream]}),
      .rdata_o(rf_rdata),
      .we_i   (rf_we),
      .waddr_i({push_stream_i, wr_ptr_q[push_stream_i]}),
      .wdata_i(push_data_i)
  );

  // Pointers, counts and head valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      rf_count_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      refill_q <= 1'b0;
      refill_stream_q <= '0;
    end else if (clr_i) begin
      head_valid_q <= '0;
      rf_count_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      refill_q <= 1'b0;
      refill_stream_q <= '0;
    end else begin
      refill_q <= rf_re & ~stream_clr_i[pop_stream];
      if (rf_re) begin
        refill_stream_q <= pop_stream;
      end
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if (stream_clr_i[s]) begin
          head_valid_q[s] <= 1'b0;
          rf_count_q[s] <= '0;
          wr_ptr_q[s] <= '0;
          rd_ptr_q[s] <= '0;
        end else begin
          if (refill_mine[s] || to_head[s]) begin
            head_valid_q[s] <= 1'b1;
          end else if (pop_i[s]) begin
            head_valid_q[s] <= 1'b0;
          end
          if (to_rf[s]) begin
            wr_ptr_q[s] <= wr_ptr_q[s] + 1'b1;
          end
          if (fetch[s]) begin
            rd_ptr_q[s] <= rd_ptr_q[s] + 1'b1;
          end
          rf_count_q[s] <= rf_count_q[s] + CountW'(to_rf[s]) - CountW'(fetch[s]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (refill_mine[s]) begin
        head_q[s] <= rf_rdata;
      end else if (to_head[s]) begin
        head_q[s] <= push_data_i;
      end
    end
  end

  assign head_valid_o = head_valid_q;
  assign head_o = head_q;

`ifndef SYNTHESIS
  // One pop at a time, only of a valid head, and pushes only with room
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop_i));
  for (genvar s = 0; s < NumStreams; s++) begin : g_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i[s] |-> head_valid_q[s]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) push_mine[s] |-> room_o[s]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) rf_count_q[s] <= CountW'(RfDepth));
    // A refill lands only on an empty head
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      refill_mine[s] |-> !head_valid_q[s]);
  end

  // The file is never read and written at one entry in one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rf_re && rf_we |-> {pop_stream, rd_ptr_q[pop_stream]} != {push_stream_i, wr_ptr_q[push_stream_i]});
`endif

endmodule

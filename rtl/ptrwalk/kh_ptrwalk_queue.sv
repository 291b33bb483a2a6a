// Entry queues of all walkers

module kh_ptrwalk_queue
  import kh_pkg::*;
  import kh_ptrwalk_defs_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    localparam int unsigned NumWalkers = Cfg.walkers,
    localparam int unsigned IdxW = (NumWalkers > 1) ? $clog2(NumWalkers) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Empty a walker's queue at its job start
    input logic [NumWalkers-1:0] reset_i,

    // Decoded entries from the rows, links already dropped
    input logic            push_i,
    input logic [IdxW-1:0] push_walker_i,
    input ent_t            push_ent_i,

    // Refill of each walker's head queue
    input  logic [NumWalkers-1:0]                enable_i,
    input  logic [NumWalkers-1:0][ HeadCntW-1:0] head_count_i,
    output logic [NumWalkers-1:0]                out_valid_o,
    output ent_t                                 out_ent_o,
    output logic [NumWalkers-1:0][QueueCntW-1:0] count_o,
    output logic [NumWalkers-1:0]                busy_o
);

  localparam int unsigned Depth = NumWalkers * QueueDepth;
  localparam int unsigned AddrW = $clog2(Depth);

  logic [NumWalkers-1:0][QueuePtrW-1:0] wr_ptr_q;
  logic [NumWalkers-1:0][QueuePtrW-1:0] rd_ptr_q;
  logic [NumWalkers-1:0][QueueCntW-1:0] count_q;
  logic [NumWalkers-1:0] req;
  logic [NumWalkers-1:0] gnt;
  logic [IdxW-1:0] rd_idx;
  logic rd_take;
  logic out_valid_q;
  logic [IdxW-1:0] out_walker_q;

  // Ask for an entry while the head queue has room for it. The count only
  // holds entries written in an earlier cycle, so a read never meets the write
  // of its own entry.
  for (genvar w = 0; w < NumWalkers; w++) begin : g_req
    logic inflight;

    assign inflight = out_valid_q & (out_walker_q == IdxW'(w));
    assign req[w] = enable_i[w] & (count_q[w] != '0) & ~reset_i[w] &
                    ((HeadCntW + 1)'(head_count_i[w]) + (HeadCntW + 1)'(inflight) <
                     (HeadCntW + 1)'(HeadDepth));
    assign out_valid_o[w] = inflight;
    assign busy_o[w] = inflight;
  end

  kh_rr_arb #(
      .N(NumWalkers)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .gnt_o    (gnt),
      .gnt_idx_o(rd_idx),
      .advance_i(rd_take)
  );

  assign rd_take = (|req) & ~clr_i;

  kh_rf_1r1w #(
      .Width($bits(ent_t)),
      .Depth(Depth)
  ) u_entries (
      .clk_i  (clk_i),
      .re_i   (rd_take),
      .raddr_i(AddrW'({rd_idx, rd_ptr_q[rd_idx]})),
      .rdata_o(out_ent_o),
      .we_i   (push_i & ~clr_i),
      .waddr_i(AddrW'({push_walker_i, wr_ptr_q[push_walker_i]})),
      .wdata_i(push_ent_i)
  );

  // Step the pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      out_valid_q <= 1'b0;
      out_walker_q <= '0;
    end else if (clr_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      out_valid_q <= 1'b0;
      out_walker_q <= '0;
    end else begin
      out_valid_q  <= rd_take;
      out_walker_q <= rd_idx;
      for (int unsigned w = 0; w < NumWalkers; w++) begin
        logic write;
        logic read;
        write = push_i & (push_walker_i == IdxW'(w));
        read  = rd_take & gnt[w];
        if (reset_i[w]) begin
          wr_ptr_q[w] <= '0;
          rd_ptr_q[w] <= '0;
          count_q[w]  <= '0;
        end else begin
          if (write) wr_ptr_q[w] <= wr_ptr_q[w] + 1'b1;
          if (read) rd_ptr_q[w] <= rd_ptr_q[w] + 1'b1;
          count_q[w] <= count_q[w] + QueueCntW'(write) - QueueCntW'(read);
        end
      end
    end
  end

  assign count_o = count_q;

`ifndef SYNTHESIS
  // A queue never overflows, and is read only where it holds an entry
  for (genvar w = 0; w < NumWalkers; w++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      push_i && push_walker_i == IdxW'(w) && !reset_i[w] |-> count_q[w] < QueueCntW'(QueueDepth));
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      rd_take && gnt[w] |-> count_q[w] != '0);
    // No entry of an old job lands after the job start empties the queue
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      reset_i[w] |-> !(push_i && push_walker_i == IdxW'(w)) && !busy_o[w]);
  end

  // Keep a model of each queue in entry order, so that every entry read is the
  // one written for it in an earlier cycle
  ent_t shadow[NumWalkers][$];
  ent_t shadow_out_q;
  logic shadow_miss_q;

  always @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      for (int w = 0; w < NumWalkers; w++) shadow[w].delete();
      shadow_miss_q <= 1'b0;
    end else begin
      shadow_miss_q <= 1'b0;
      if (rd_take) begin
        if (shadow[rd_idx].size() == 0) begin
          shadow_miss_q <= 1'b1;
        end else begin
          shadow_out_q <= shadow[rd_idx].pop_front();
        end
      end
      for (int w = 0; w < NumWalkers; w++) begin
        if (reset_i[w]) shadow[w].delete();
      end
      if (push_i && !reset_i[push_walker_i]) shadow[push_walker_i].push_back(push_ent_i);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    out_valid_q |-> !shadow_miss_q && out_ent_o == shadow_out_q);

  // One read per cycle, granted only where asked
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt & req));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_take |-> req[rd_idx]);
`endif

endmodule

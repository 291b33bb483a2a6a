// Write burst planner

module kh_dmawr_plan
  import kh_pkg::*;
#(
    parameter int unsigned NumWalkers = 4,
    parameter int unsigned NumTags = 512,
    parameter int unsigned TrkW = 4,
    parameter int unsigned NburstW = 4,
    parameter type ent_t = logic,
    parameter type order_t = logic,
    parameter type op_t = logic
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clr_i,
    input  logic    [   NumTags-1:0] cancel_i,
    input  logic                     drain_i,
    // Chunks in stream order
    input  logic                     order_valid_i,
    input  order_t                   order_i,
    output logic                     order_pop_o,
    // Walker queues
    input  logic    [NumWalkers-1:0] q_valid_i,
    input  ent_t    [NumWalkers-1:0] q_head_i,
    output logic    [NumWalkers-1:0] q_pop_o,
    // Burst indices and dropped bursts
    input  logic                     idx_avail_i,
    input  logic    [  WrBurstW-1:0] idx_i,
    output logic                     idx_take_o,
    output logic    [      TrkW-1:0] idx_trk_o,
    output logic                     skip_o,
    output logic    [      TrkW-1:0] skip_trk_o,
    output logic    [   NburstW-1:0] skip_n_o,
    // Burst addresses
    output axi_ax_t                  aw_o,
    output logic                     aw_valid_o,
    input  logic                     aw_ready_i,
    // Realigner operations
    output op_t                      op_o,
    output logic                     op_valid_o,
    input  logic                     op_ready_i,
    output logic                     busy_o
);

  localparam int unsigned BurstBytes = 512;

  // Realigner operation kinds
  localparam logic [1:0] OpHdr = 2'd0;
  localparam logic [1:0] OpWrite = 2'd1;
  localparam logic [1:0] OpSkip = 2'd2;
  localparam logic [1:0] OpDrain = 2'd3;

  // Chunk and segment in progress
  logic                   in_chunk_q;
  logic                   seen_q;
  logic [    WalkerW-1:0] cur_w_q;
  logic                   drop_q;
  logic                   act_q;
  logic                   open_q;
  logic [   PageOffW-1:0] off_q;
  logic [ChunkBytesW-1:0] rem_q;
  logic [    NburstW-1:0] nb_q;
  logic [       TagW-1:0] tag_q;
  logic [       TrkW-1:0] trk_q;
  logic [       PfnW-1:0] pfn_q;
  logic                   cend_q;

  // Current view, from the registers or the queue head
  ent_t                   head;
  logic                   head_valid;
  logic [   PageOffW-1:0] v_off;
  logic [ChunkBytesW-1:0] v_rem;
  logic [    NburstW-1:0] v_nb;
  logic [       TagW-1:0] v_tag;
  logic [       TrkW-1:0] v_trk;
  logic [       PfnW-1:0] v_pfn;
  logic                   v_cend;
  logic                   cancelled;

  // Beat arithmetic
  logic [            4:0] lo;
  logic [            5:0] room;
  logic [            5:0] n;
  logic [            9:0] to_bound;
  logic [            9:0] blen;
  logic [           10:0] beat_span;
  logic                   beat_last;
  logic                   seg_done;

  // Actions this cycle
  logic                   do_start;
  logic                   do_stale;
  logic                   do_trunc;
  logic                   do_cut;
  logic                   do_skip_head;
  logic                   do_cancel_act;
  logic                   do_beat;
  logic [ NumWalkers-1:0] sweep;

  assign head = q_head_i[cur_w_q];
  assign head_valid = q_valid_i[cur_w_q];

  always_comb begin
    if (act_q) begin
      v_off  = off_q;
      v_rem  = rem_q;
      v_nb   = nb_q;
      v_tag  = tag_q;
      v_trk  = trk_q;
      v_pfn  = pfn_q;
      v_cend = cend_q;
    end else begin
      v_off  = head.offset;
      v_rem  = head.len;
      v_nb   = head.nburst;
      v_tag  = head.tag;
      v_trk  = head.trk;
      v_pfn  = head.pfn;
      v_cend = head.chunk_end;
    end
  end

  // Stop issuing bursts for a cancelled command or during a drain
  assign cancelled = cancel_i[v_tag] || drain_i;

  // Cut the next beat at the 32-byte lane end, the segment end and the burst end
  assign lo = v_off[4:0];
  assign room = 6'd32 - 6'(lo);
  assign n = (32'(v_rem) < 32'(room)) ? 6'(v_rem) : room;
  assign to_bound = 10'(BurstBytes) - 10'(v_off[8:0]);
  assign blen = (32'(v_rem) < 32'(to_bound)) ? 10'(v_rem) : to_bound;
  assign beat_span = 11'(lo) + 11'(blen) + 11'd31;
  assign seg_done = (32'(n) == 32'(v_rem));
  assign beat_last = seg_done || ((10'(v_off[8:0]) + 10'(n)) == 10'(BurstBytes));

  // Choose this cycle's action
  always_comb begin
    do_start      = 1'b0;
    do_stale      = 1'b0;
    do_trunc      = 1'b0;
    do_cut        = 1'b0;
    do_skip_head  = 1'b0;
    do_cancel_act = 1'b0;
    do_beat       = 1'b0;
    if (!in_chunk_q) begin
      do_start = order_valid_i && op_ready_i;
    end else if (!act_q) begin
      if (head_valid && op_ready_i) begin
        if (head.end_mark) begin
          do_stale = !seen_q;
          do_trunc = seen_q;
        end else if (head.chunk_start && seen_q) begin
          // A walker that stops inside a chunk sends its drop segments before
          // the end mark, so the next chunk start also closes the open chunk
          do_cut = 1'b1;
        end else if (head.bit_bucket || drop_q || cancelled) begin
          do_skip_head = 1'b1;
        end else begin
          do_beat = idx_avail_i && aw_ready_i;
        end
      end
    end else if (op_ready_i) begin
      if (!open_q && cancelled) begin
        do_cancel_act = 1'b1;
      end else begin
        do_beat = open_q || (idx_avail_i && aw_ready_i);
      end
    end
  end

  // Drop end marks of finished commands at the heads of other queues
  for (genvar w = 0; w < NumWalkers; w++) begin : g_sweep
    assign sweep[w] = q_valid_i[w] && q_head_i[w].end_mark &&
        !(in_chunk_q && (cur_w_q == WalkerW'(w)));
  end

  always_comb begin
    q_pop_o = sweep;
    if (do_stale || do_trunc || do_skip_head || (do_beat && !act_q)) begin
      q_pop_o[cur_w_q] = 1'b1;
    end
  end

  assign order_pop_o = do_start;

  // Burst index and tracker updates
  assign idx_take_o = do_beat && !open_q;
  assign idx_trk_o = v_trk;
  assign skip_o = (do_skip_head && !head.bit_bucket && (head.nburst != '0)) || do_cancel_act;
  assign skip_trk_o = v_trk;
  assign skip_n_o = v_nb;

  // Issue the burst address with its first beat
  always_comb begin
    aw_o       = '0;
    aw_o.id    = HostIdW'(idx_i);
    aw_o.addr  = {v_pfn, v_off};
    aw_o.len   = 8'((beat_span >> 5) - 11'd1);
    aw_o.size  = 3'd5;
    aw_o.burst = AxiBurstIncr;
  end

  assign aw_valid_o = idx_take_o;

  // Emit the operation
  always_comb begin
    op_o       = '0;
    op_valid_o = 1'b0;
    op_o.lo    = lo;
    op_o.last  = beat_last;
    if (do_start) begin
      op_o.kind  = OpHdr;
      op_valid_o = !order_i.drop;
    end else if (do_trunc || do_cut) begin
      op_o.kind  = OpDrain;
      op_valid_o = !drop_q;
    end else if (do_skip_head || do_cancel_act) begin
      op_o.kind  = OpSkip;
      op_o.n     = v_rem;
      op_valid_o = !drop_q;
    end else if (do_beat) begin
      op_o.kind  = OpWrite;
      op_o.n     = ChunkBytesW'(n);
      op_valid_o = 1'b1;
    end
  end

  // Chunk and segment state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_chunk_q <= 1'b0;
      seen_q     <= 1'b0;
      cur_w_q    <= '0;
      drop_q     <= 1'b0;
      act_q      <= 1'b0;
      open_q     <= 1'b0;
    end else if (clr_i) begin
      in_chunk_q <= 1'b0;
      seen_q     <= 1'b0;
      cur_w_q    <= '0;
      drop_q     <= 1'b0;
      act_q      <= 1'b0;
      open_q     <= 1'b0;
    end else begin
      if (do_start) begin
        in_chunk_q <= 1'b1;
        seen_q     <= 1'b0;
        cur_w_q    <= order_i.walker;
        drop_q     <= order_i.drop;
      end
      if (do_trunc || do_cut) begin
        in_chunk_q <= 1'b0;
      end
      if (do_skip_head) begin
        seen_q <= 1'b1;
        if (head.chunk_end) begin
          in_chunk_q <= 1'b0;
        end
      end
      if (do_cancel_act) begin
        act_q <= 1'b0;
        if (cend_q) begin
          in_chunk_q <= 1'b0;
        end
      end
      if (do_beat) begin
        seen_q <= 1'b1;
        open_q <= !beat_last;
        act_q  <= !seg_done;
        if (seg_done && v_cend) begin
          in_chunk_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_beat) begin
      off_q <= v_off + PageOffW'(n);
      rem_q <= v_rem - ChunkBytesW'(n);
      nb_q  <= v_nb - NburstW'(beat_last);
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_beat && !act_q) begin
      tag_q  <= head.tag;
      trk_q  <= head.trk;
      pfn_q  <= head.pfn;
      cend_q <= head.chunk_end;
    end
  end

  assign busy_o = in_chunk_q;

`ifndef SYNTHESIS
  // Operations and addresses are issued only with room
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_o |-> op_ready_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o |-> aw_ready_i);

  // Writes stay inside one 512-byte window and one bus beat
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_beat |-> (n != '0) && (32'(lo) + 32'(n) <= 32));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_beat && !open_q |-> beat_span <= 11'(16 * 32 + 31));

  // The burst count runs out with the segment
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_beat && seg_done |-> v_nb == NburstW'(1));
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_beat && beat_last |-> v_nb != '0);

  // The current walker is not swept
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_chunk_q |-> !sweep[cur_w_q]);
`endif

endmodule

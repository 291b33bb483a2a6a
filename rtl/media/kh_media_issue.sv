// Media request builder

module kh_media_issue
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type job_t = kh_pkg::kh_media_job_t,
    parameter int unsigned NumCtx = 32,
    localparam int unsigned CtxW = $clog2(NumCtx),
    localparam int unsigned WinW = $clog2(Cfg.rd_lookahead)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic drain_i,

    // Cancel bits by tag and by context
    input logic [Cfg.num_tags-1:0] cancel_i,
    input logic [      NumCtx-1:0] cxl_i,

    // Job table writes
    input logic            job_we_i,
    input logic [CtxW-1:0] job_ctx_i,
    input job_t            job_i,

    // Requests to build, through a queue of 4
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [  CtxW-1:0] in_ctx_i,
    input  logic [ChunkW-1:0] in_chunk_i,
    input  logic [ SlotW-1:0] in_slot_i,

    // Built request at the head of the stream
    output logic [  CtxW-1:0] out_ctx_o,
    output logic [  TagW-1:0] out_tag_o,
    output logic [  WinW-1:0] out_entry_o,
    output logic [ SlotW-1:0] out_slot_o,

    // Drop of the head before its first beat, and the free of its slot
    output logic drop_want_o,
    input  logic drop_gnt_i,
    output logic drop_done_o,

    // Request stream
    output logic [MediaW-1:0] mreq_tdata_o,
    output logic              mreq_tlast_o,
    output logic              mreq_tvalid_o,
    input  logic              mreq_tready_i,
    output logic              sent_o,
    output logic              busy_o
);

  localparam int unsigned OutDepth = 2;
  localparam int unsigned CreditW = $clog2(OutDepth + 3);

  typedef struct packed {
    logic [CtxW-1:0]   ctx;
    logic [ChunkW-1:0] chunk;
    logic [SlotW-1:0]  slot;
  } queued_t;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic            has_slot;
    kh_media_req_t   req;
  } out_t;

  // --------------------------------------------------------------------------
  // Issue queue
  // --------------------------------------------------------------------------

  queued_t queue_head;
  logic queue_valid;
  logic queue_ready;

  kh_fifo #(
      .T    (queued_t),
      .Depth(4)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  ('{ctx: in_ctx_i, chunk: in_chunk_i, slot: in_slot_i}),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_ready),
      .out_data_o (queue_head),
      .count_o    ()
  );

  // --------------------------------------------------------------------------
  // Job table
  // --------------------------------------------------------------------------

  // The table read is held off by a write, so a job entry is never read in
  // the cycle it is written.
  logic [CtxW-1:0] ram_addr;
  logic ram_en;
  job_t ram_rdata;
  logic [$bits(job_t)-1:0] ram_rdata_raw;
  logic take;

  assign take = queue_valid && queue_ready;
  assign ram_en = job_we_i || take;
  assign ram_addr = job_we_i ? job_ctx_i : queue_head.ctx;
  assign ram_rdata = job_t'(ram_rdata_raw);

  // The namespace format beyond the block size, and in the lean build the PI
  // fields, do not shape the request
  logic unused_job;
  assign unused_job = ^{ram_rdata.fmt.ms8, ram_rdata.fmt.pi_first, ram_rdata.slot, ram_rdata.pract,
                        ram_rdata.ref_tag, ram_rdata.app_tag, ram_rdata.app_mask,
                        ram_rdata.fmt.pi_type};

  kh_sram_sp #(
      .Width($bits(job_t)),
      .Depth(NumCtx)
  ) u_job_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (job_we_i),
      .addr_i (ram_addr),
      .wdata_i(job_i),
      .rdata_o(ram_rdata_raw)
  );

  // Reserve space in the output FIFO for each request in the pipeline
  logic [CreditW-1:0] credit_q;
  logic out_valid;
  logic out_pop;

  assign queue_ready = !job_we_i && (credit_q != '0) && !clr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(OutDepth);
    end else if (clr_i) begin
      credit_q <= CreditW'(OutDepth);
    end else if (take != out_pop) begin
      credit_q <= take ? credit_q - 1'b1 : credit_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: the job entry comes out of the table
  // --------------------------------------------------------------------------

  logic s1_valid_q;
  logic [CtxW-1:0] s1_ctx_q;
  logic [ChunkW-1:0] s1_chunk_q;
  logic [SlotW-1:0] s1_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (clr_i) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      s1_ctx_q   <= queue_head.ctx;
      s1_chunk_q <= queue_head.chunk;
      s1_slot_q  <= queue_head.slot;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: chunk offsets and the low half of the LBA
  // --------------------------------------------------------------------------

  logic per_chunk;
  logic [18:0] start_block;
  logic [16:0] total_blocks;
  logic [16:0] left_blocks;
  logic [3:0] chunk_blocks;
  logic [31:0] lba_lo;
  logic lba_carry;
  logic [31:0] nblocks;

  // Read and Write carry one chunk each, the rest one request per command
  assign per_chunk = (ram_rdata.opcode == OpcRead) || (ram_rdata.opcode == OpcWrite);
  assign start_block = ram_rdata.fmt.lbads_4k ? {3'b000, s1_chunk_q} : {s1_chunk_q, 3'b000};
  assign total_blocks = {1'b0, ram_rdata.nlb} + 17'd1;
  assign left_blocks = total_blocks - start_block[16:0];
  assign chunk_blocks = ram_rdata.fmt.lbads_4k ? 4'd1 : 4'd8;
  assign {lba_carry, lba_lo} = {1'b0, ram_rdata.slba[31:0]} +
      (per_chunk ? {14'd0, start_block} : 33'd0);

  always_comb begin
    if (ram_rdata.opcode == OpcFlush) begin
      nblocks = '0;
    end else if (!per_chunk || (left_blocks < {13'd0, chunk_blocks})) begin
      nblocks = per_chunk ? {15'd0, left_blocks} : {15'd0, total_blocks};
    end else begin
      nblocks = {28'd0, chunk_blocks};
    end
  end

  logic s2_valid_q;
  logic [CtxW-1:0] s2_ctx_q;
  kh_media_req_t s2_req_q;
  logic s2_carry_q;
  logic s2_has_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (clr_i) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  kh_media_req_t s1_req;

  always_comb begin
    s1_req = '0;
    s1_req.opcode = ram_rdata.opcode;
    s1_req.flags.fua = ram_rdata.fua;
    s1_req.flags.dealloc = ram_rdata.dealloc;
    s1_req.flags.last_chunk = !per_chunk || (s1_chunk_q == ram_rdata.num_chunks - 16'd1);
    s1_req.tag = 16'(ram_rdata.tag);
    s1_req.chunk = per_chunk ? s1_chunk_q : '0;
    s1_req.slot = (ram_rdata.opcode == OpcFlush || ram_rdata.opcode == OpcWriteZeroes) ? '0 :
        8'(s1_slot_q);
    s1_req.ns = 8'(ram_rdata.ns);
    s1_req.lba[31:0] = lba_lo;
    s1_req.nblocks = nblocks;
  end

  // PI seeds, only where PI is built in
  if (Cfg.pi_en) begin : g_pi_seeds
    logic [31:0] ref_tag;
    assign ref_tag = (per_chunk && (ram_rdata.fmt.pi_type == 2'd1 || ram_rdata.fmt.pi_type == 2'd2)) ?
        ram_rdata.ref_tag + {13'd0, start_block} : ram_rdata.ref_tag;

    always_ff @(posedge clk_i) begin
      if (s1_valid_q) begin
        s2_req_q.flags.pi_check <= (ram_rdata.fmt.pi_type != 2'd0);
        s2_req_q.ref_tag <= ref_tag;
        s2_req_q.app_tag <= ram_rdata.app_tag;
        s2_req_q.app_mask <= ram_rdata.app_mask;
      end
    end
  end else begin : g_no_pi_seeds
    always_ff @(posedge clk_i) begin
      if (s1_valid_q) begin
        s2_req_q.flags.pi_check <= 1'b0;
        s2_req_q.ref_tag <= '0;
        s2_req_q.app_tag <= '0;
        s2_req_q.app_mask <= '0;
      end
    end
  end

  // The PI half of the request is registered on its own above
  logic unused_s1;
  assign unused_s1 = ^{s1_req.rsvd1, s1_req.app_mask, s1_req.app_tag, s1_req.ref_tag,
                       s1_req.lba[63:32], s1_req.flags.pi_check, s1_req.flags.rsvd};

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_ctx_q <= s1_ctx_q;
      s2_req_q.rsvd1 <= '0;
      s2_req_q.nblocks <= s1_req.nblocks;
      s2_req_q.lba[31:0] <= s1_req.lba[31:0];
      s2_req_q.ns <= s1_req.ns;
      s2_req_q.slot <= s1_req.slot;
      s2_req_q.chunk <= s1_req.chunk;
      s2_req_q.tag <= s1_req.tag;
      s2_req_q.flags.rsvd <= '0;
      s2_req_q.flags.last_chunk <= s1_req.flags.last_chunk;
      s2_req_q.flags.dealloc <= s1_req.flags.dealloc;
      s2_req_q.flags.fua <= s1_req.flags.fua;
      s2_req_q.opcode <= s1_req.opcode;
      s2_req_q.lba[63:32] <= ram_rdata.slba[63:32];
      s2_carry_q <= lba_carry;
      s2_has_slot_q <= (ram_rdata.opcode != OpcFlush) && (ram_rdata.opcode != OpcWriteZeroes);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: the high half of the LBA, then the output FIFO
  // --------------------------------------------------------------------------

  out_t out_in;
  out_t out_head;
  logic out_in_ready;

  always_comb begin
    out_in.ctx = s2_ctx_q;
    out_in.has_slot = s2_has_slot_q;
    out_in.req = s2_req_q;
    out_in.req.lba[63:32] = s2_req_q.lba[63:32] + {31'd0, s2_carry_q};
  end

  kh_fifo #(
      .T    (out_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (s2_valid_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_head),
      .count_o    ()
  );

  assign out_ctx_o = out_head.ctx;
  assign out_tag_o = out_head.req.tag[TagW-1:0];
  assign out_entry_o = out_head.req.chunk[WinW-1:0];
  assign out_slot_o = out_head.req.slot[SlotW-1:0];

  // --------------------------------------------------------------------------
  // Request stream
  // --------------------------------------------------------------------------

  // A request is dropped before its first beat if its command was cancelled
  // or a drain has begun. Once the first beat is offered it is sent, because a
  // stream beat cannot be withdrawn.
  logic beat1_q;
  logic offered_q;
  logic req_drop;

  assign req_drop = out_valid && !beat1_q && !offered_q &&
      (drain_i || cxl_i[out_head.ctx] || cancel_i[out_head.req.tag[TagW-1:0]]);
  assign drop_want_o = req_drop && out_head.has_slot;
  assign drop_done_o = req_drop && (!out_head.has_slot || drop_gnt_i);

  assign mreq_tvalid_o = out_valid && !req_drop;
  assign mreq_tdata_o = beat1_q ? out_head.req[2*MediaW-1:MediaW] : out_head.req[MediaW-1:0];
  assign mreq_tlast_o = beat1_q;
  assign sent_o = mreq_tvalid_o && mreq_tready_i && !beat1_q;
  assign out_pop = (mreq_tvalid_o && mreq_tready_i && beat1_q) || drop_done_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat1_q   <= 1'b0;
      offered_q <= 1'b0;
    end else if (clr_i) begin
      beat1_q   <= 1'b0;
      offered_q <= 1'b0;
    end else begin
      if (mreq_tvalid_o && mreq_tready_i) beat1_q <= !beat1_q;
      offered_q <= mreq_tvalid_o && !mreq_tready_i && !beat1_q;
    end
  end
  assign busy_o = queue_valid || s1_valid_q || s2_valid_q || out_valid;

`ifndef SYNTHESIS
  // Space was reserved for every request that reaches the FIFO
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) s2_valid_q |-> out_in_ready)
  else $error("media request built without reserved space");
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditW'(OutDepth));

  // A chunk lies inside its command
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && per_chunk |-> s1_chunk_q < ram_rdata.num_chunks);

  // A request is pushed only into room
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) in_valid_i |-> in_ready_o);
`endif

endmodule

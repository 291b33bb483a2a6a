// PRP and SGL walker

module kh_ptrwalk_walker
  import kh_pkg::*;
  import kh_ptrwalk_defs_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter int unsigned Index = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Job
    input  logic                            job_valid_i,
    input  kh_walk_job_t                    job_i,
    output logic                            free_o,
    input  logic         [Cfg.num_tags-1:0] cancel_i,
    input  logic                            drain_i,

    // Bind to kh_media
    output logic            bind_valid_o,
    output logic [TagW-1:0] tag_o,
    input  logic            bind_ready_i,

    // Ready read chunks
    input  logic         chunk_valid_i,
    input  kh_rd_chunk_t chunk_i,
    output logic         chunk_ready_o,
    output logic         chunk_room_o,

    // Segments
    output kh_seg_t seg_o,
    output logic    seg_valid_o,
    input  logic    seg_ready_i,

    // Release
    input logic rel_i,

    // List fetches
    output axi_ax_t ar_o,
    output logic    ar_valid_o,
    input  logic    ar_ready_i,
    input  axi_r_t  r_i,

    // List rows
    output row_req_t             row_req_o,
    input  row_rsp_t             row_rsp_i,
    input  follow_t              follow_i,
    input  logic     [HeldW-1:0] held_add_i,
    input  logic                 link_drop_i,

    // Entry queue
    input  logic                 queue_valid_i,
    input  ent_t                 queue_ent_i,
    input  logic [QueueCntW-1:0] queue_count_i,
    input  logic                 queue_busy_i,
    output logic                 queue_en_o,
    output logic [ HeadCntW-1:0] head_count_o,

    // Errors
    output logic       evt_valid_o,
    output kh_status_t evt_status_o,
    input  logic       evt_ready_i,
    input  logic       evt_held_i,

    output logic busy_o
);

  localparam int unsigned SettleCycles = 4;
  localparam int unsigned HoldDepth = 2;
  localparam int unsigned HoldCountW = $clog2(HoldDepth + 1);

  typedef enum logic [3:0] {
    StIdle,
    StSize,
    StPages,
    StSeed,
    StLoad,
    StChunk,
    StCalc,
    StEmit,
    StSettle,
    StDrop,
    StMark,
    StWaitRel,
    // Kept last so that the codes of the other states stay as kh_nvme's probes read them
    StSeed2
  } state_e;

  // --------------------------------------------------------------------------
  // Job registers
  // --------------------------------------------------------------------------

  state_e state_q;
  kh_walk_job_t job_q;
  logic sgl_mode;
  logic read_chunks;
  logic cancel_q;
  logic abort;
  logic fetch_err;
  logic rel_q;
  logic bind_q;
  logic evt_q;
  logic erred_q;
  kh_status_t evt_status_q;
  logic [31:0] rest_q;
  logic only_first_q;
  logic [20:0] pages_q;
  logic [$clog2(SettleCycles+1)-1:0] settle_q;
  logic list_busy;

  assign sgl_mode = Cfg.sgl_en & job_q.sgl;
  assign read_chunks = job_q.to_host & ~job_q.fw_slot;

  // Host bytes per full chunk
  logic carry_meta;
  logic [RemW-1:0] chunk_host;
  logic [31:0] ref_step;

  if (Cfg.pi_en) begin : g_pi
    assign carry_meta = job_q.fmt.ms8 & ~(job_q.pract & (job_q.fmt.pi_type != 2'd0));
    assign chunk_host = !carry_meta ? RemW'(4096) : job_q.fmt.lbads_4k ? RemW'(4104) : RemW'(4160);
    assign ref_step = (job_q.fmt.pi_type == 2'd1 || job_q.fmt.pi_type == 2'd2) ?
                      (job_q.fmt.lbads_4k ? 32'd1 : 32'd8) : 32'd0;
  end else begin : g_no_pi
    assign carry_meta = 1'b0;
    assign chunk_host = RemW'(4096);
    assign ref_step   = '0;
  end

  // --------------------------------------------------------------------------
  // Head queue
  // --------------------------------------------------------------------------

  // The entries of the command and the list entries from the walker's queue
  // enter a short queue, and the walk takes them at its head
  logic [UsedW-1:0] used_q;
  logic head_valid;
  ent_t head;
  logic pop;
  logic [CntW-1:0] alloc_count;
  logic [1:0] seed_count;
  ent_t [1:0] seed;
  logic seed_push;
  logic head_push;
  ent_t head_in;
  logic head_ready;
  logic [HeadCntW-1:0] head_count;
  logic job_start;

  assign job_start = job_valid_i & (state_q == StIdle);
  assign seed_push = ((state_q == StSeed) & (seed_count != '0) |
                      (state_q == StSeed2) & (seed_count == 2'd2)) & ~abort;
  assign head_push = seed_push | queue_valid_i;
  assign head_in = seed_push ? seed[(state_q==StSeed2)?1 : 0] : queue_ent_i;

  kh_fifo #(
      .T    (ent_t),
      .Depth(HeadDepth)
  ) u_head (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i | job_start),
      .in_valid_i (head_push),
      .in_ready_o (head_ready),
      .in_data_i  (head_in),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (head_count)
  );

  // --------------------------------------------------------------------------
  // Segment generator
  // --------------------------------------------------------------------------

  logic [31:0] cmd_rem_q;
  logic [RemW-1:0] chunk_rem_q;
  logic [ChunkW-1:0] chunk_idx_q;
  logic [31:0] ref_tag_q;
  logic in_chunk_q;
  kh_chunk_hdr_t hdr_q;
  kh_chunk_hdr_t hdr_view;
  ent_kind_e cur_kind_q;
  logic cur_sgl_end_q;
  logic [PfnW-1:0] cur_pfn_q;
  logic [PfnW-1:0] cur_pfn_next_q;
  logic [PageOffW-1:0] cur_off_q;
  logic [31:0] cur_rem_q;
  logic [RemW-1:0] len_q;
  logic hold_valid;
  kh_rd_chunk_t hold;
  logic hold_pop;
  logic hold_ready;
  logic [HoldCountW-1:0] hold_count;
  logic chunk_take;

  // Segment length
  logic [RemW-1:0] calc_page;
  logic [RemW-1:0] calc_cmd;
  logic [RemW-1:0] calc_cur;
  logic [RemW-1:0] calc_len;

  always_comb begin
    calc_page = (cur_kind_q == EntBucket) ? RemW'(PageBytes) : RemW'(PageBytes) - RemW'(cur_off_q);
    calc_cmd  = (cmd_rem_q[31:RemW] != '0) ? RemMax : cmd_rem_q[RemW-1:0];
    calc_cur  = (cur_rem_q[31:RemW] != '0) ? RemMax : cur_rem_q[RemW-1:0];
    calc_len  = calc_page;
    if (chunk_rem_q < calc_len) calc_len = chunk_rem_q;
    if (calc_cmd < calc_len) calc_len = calc_cmd;
    if (calc_cur < calc_len) calc_len = calc_cur;
  end

  // Emit flags
  logic emit_last;
  logic emit_chunk_end;
  logic emit_ent_done;
  logic emit_page_end;

  assign emit_last = (cmd_rem_q == 32'(len_q));
  assign emit_chunk_end = (chunk_rem_q == len_q);
  assign emit_ent_done = (cur_rem_q == 32'(len_q));
  assign emit_page_end = (RemW'(cur_off_q) + len_q) == RemW'(PageBytes);

  // Chunk sizing
  logic chunk_full;
  logic [RemW-1:0] chunk_bytes;
  logic [RemW-1:0] chunk_data;
  logic [3:0] chunk_blocks;

  always_comb begin
    chunk_full   = (cmd_rem_q >= 32'(chunk_host));
    chunk_bytes  = chunk_full ? chunk_host : cmd_rem_q[RemW-1:0];
    chunk_blocks = 4'd0;
    if (job_q.fmt.lbads_4k) begin
      chunk_blocks = 4'd1;
    end else begin
      for (int unsigned k = 1; k <= 8; k++) begin
        if (chunk_bytes >= RemW'(520 * k)) chunk_blocks = 4'(k);
      end
    end
    chunk_data = carry_meta ? chunk_bytes - RemW'({chunk_blocks, 3'b000}) : chunk_bytes;
  end

  // Hold ready chunks from kh_media
  logic chunk_accept;

  assign chunk_accept = read_chunks & (state_q inside {StSize, StPages, StSeed, StSeed2, StLoad,
                                                        StChunk, StCalc, StEmit, StSettle, StDrop});
  assign chunk_ready_o = chunk_accept & hold_ready & (chunk_i.tag == job_q.tag);
  assign chunk_take = chunk_valid_i & chunk_ready_o;
  // A place is free for a ready chunk, so kh_media may load one for this walker
  // Taken from the count flops, not the FIFO ready, so the clear does not run
  // on through kh_media's delivery logic.
  assign chunk_room_o = (hold_count != HoldCountW'(HoldDepth));

  kh_fifo #(
      .T    (kh_rd_chunk_t),
      .Depth(HoldDepth)
  ) u_hold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (chunk_take),
      .in_ready_o (hold_ready),
      .in_data_i  (chunk_i),
      .out_valid_o(hold_valid),
      .out_ready_i(hold_pop),
      .out_data_o (hold),
      .count_o    (hold_count)
  );

  // Abort on cancel, drain or a list fetch error
  assign abort = (cancel_q | drain_i | fetch_err) &
                 (state_q inside {StSize, StPages, StSeed, StSeed2, StLoad, StChunk, StCalc, StEmit});

  // Entries from the command and from list reads
  logic [31:0] first_len;
  logic [HeldW-1:0] held_seed;
  logic fetch_quiet;
  logic [HeldW-1:0] held_add;

  assign first_len = 32'(PageBytes) - 32'(job_q.dptr1[PageOffW-1:0]);

  // Read entries only while walking. A list error stops the walk in the same
  // cycle through the abort, so it is left out here to keep the read request
  // off the row store's response.
  logic rd_en;

  assign rd_en = (state_q inside {StLoad, StChunk, StCalc, StEmit}) & ~cancel_q & ~drain_i;
  assign queue_en_o = rd_en;
  assign head_count_o = head_count;

  // Read SGL descriptors ahead while the held entries do not cover the chunk
  // being sent or waited for. PRP walks never need it, because 5 list entries
  // cover any chunk. It is registered, because a group issued a cycle late or
  // one more group of the command costs nothing.
  logic [RemW-1:0] need_bytes;
  logic covered;
  logic ahead_q;
  logic [HeldW-1:0] held_q;

  assign need_bytes = in_chunk_q ? chunk_rem_q : chunk_bytes;
  assign covered = (32'(held_q) + cur_rem_q) >= 32'(need_bytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= 1'b0;
    end else if (clr_i || job_start) begin
      ahead_q <= 1'b0;
    end else begin
      ahead_q <= sgl_mode & ~covered & (state_q inside {StLoad, StChunk, StCalc, StEmit});
    end
  end

  kh_ptrwalk_list #(
      .Cfg  (Cfg),
      .Index(Index)
  ) u_list (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .job_start_i  (job_start),
      .job_i        (job_q),
      .sgl_mode_i   (sgl_mode),
      .only_first_i (only_first_q),
      .pages_i      (pages_q),
      .seed_i       ((state_q == StSeed) && !abort),
      .fetch_en_i   ((state_q inside {StLoad, StChunk, StCalc, StEmit}) && !abort),
      .ahead_i      (ahead_q),
      .used_i       (used_q),
      .alloc_count_o(alloc_count),
      .seed_count_o (seed_count),
      .seed_o       (seed),
      .held_seed_o  (held_seed),
      .quiet_o      (fetch_quiet),
      .held_add_i   (held_add_i),
      .held_add_o   (held_add),
      .rd_en_i      (rd_en),
      .queue_count_i(queue_count_i),
      .row_req_o    (row_req_o),
      .row_rsp_i    (row_rsp_i),
      .follow_i     (follow_i),
      .ar_o         (ar_o),
      .ar_valid_o   (ar_valid_o),
      .ar_ready_i   (ar_ready_i),
      .r_i          (r_i),
      .busy_o       (list_busy)
  );

  assign fetch_err = row_rsp_i.fetch_err;

  // Count the entries reserved and not yet taken. A link entry gives its place
  // back when it is decoded, because it never enters the queue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else if (clr_i || job_start) begin
      used_q <= '0;
    end else begin
      used_q <= used_q + UsedW'(alloc_count) - UsedW'(pop) - UsedW'(link_drop_i);
    end
  end

  // Count the data bytes of the entries held
  logic [HeldW-1:0] held_sub;

  assign held_sub = pop ? HeldW'(held_len(head.kind, head.len)) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (clr_i || job_start) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + held_seed + held_add - held_sub;
    end
  end

  // Open a chunk only once it can be sent without waiting for a list read, so a
  // walker that waits for host memory does not hold a segment channel. A chunk
  // that needs more entries than the walker can reserve opens when every place
  // is taken, and is then sent short of entries.
  logic chunk_go;
  logic short_q;

  assign chunk_go = covered | fetch_quiet;

  // Walk state
  logic load_ok;
  logic unsent_chunk;
  logic load_empty;
  logic [31:0] load_rem;

  assign pop = (state_q == StLoad) & ~abort & head_valid;
  assign load_empty = (head.kind == EntData || head.kind == EntBucket) && head.len == '0;
  assign load_ok = (head.kind == EntData || head.kind == EntBucket) && !load_empty;
  assign load_rem = head.len;
  assign unsent_chunk = read_chunks & in_chunk_q & (chunk_rem_q == hdr_q.host_bytes);
  assign hold_pop = (state_q == StChunk) & ~abort & read_chunks & hold_valid & chunk_go |
                    (state_q == StDrop) & seg_ready_i & ~unsent_chunk & hold_valid;

  // Raise an error event
  logic err_raise;
  logic [7:0] err_sc;

  always_comb begin
    err_raise = 1'b0;
    err_sc = ScDataXferError;
    if (fetch_err &&
        state_q inside {StSize, StPages, StSeed, StSeed2, StLoad, StChunk, StCalc, StEmit}) begin
      err_raise = 1'b1;
    // A list read that fails while the end mark waits for it is reported too,
    // unless the command already stopped on an error, a cancel or a drain
    end else if (fetch_err && (state_q == StMark) && !erred_q && !cancel_q && !drain_i) begin
      err_raise = 1'b1;
    end else if (pop) begin
      if (head.kind == EntBad) begin
        err_raise = 1'b1;
        err_sc = head.sc;
      end else if (load_empty && head.sgl_end && cmd_rem_q != '0) begin
        err_raise = 1'b1;
        err_sc = ScSglDataLenInvalid;
      end
    end else if (state_q == StEmit && seg_ready_i && emit_ent_done && !emit_last &&
                 cur_sgl_end_q) begin
      err_raise = 1'b1;
      err_sc = ScSglDataLenInvalid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      cancel_q <= 1'b0;
      rel_q <= 1'b0;
      bind_q <= 1'b0;
      evt_q <= 1'b0;
      erred_q <= 1'b0;
      evt_status_q <= '0;
      settle_q <= '0;
      only_first_q <= 1'b0;
      rest_q <= '0;
      pages_q <= '0;
      cmd_rem_q <= '0;
      chunk_rem_q <= '0;
      chunk_idx_q <= '0;
      ref_tag_q <= '0;
      in_chunk_q <= 1'b0;
      short_q <= 1'b0;
      cur_kind_q <= EntData;
      cur_sgl_end_q <= 1'b0;
      cur_pfn_q <= '0;
      cur_pfn_next_q <= '0;
      cur_off_q <= '0;
      cur_rem_q <= '0;
      len_q <= '0;
      hdr_q <= '0;
    end else if (clr_i) begin
      state_q <= StIdle;
      cancel_q <= 1'b0;
      rel_q <= 1'b0;
      bind_q <= 1'b0;
      evt_q <= 1'b0;
      erred_q <= 1'b0;
      evt_status_q <= '0;
      settle_q <= '0;
      only_first_q <= 1'b0;
      rest_q <= '0;
      pages_q <= '0;
      cmd_rem_q <= '0;
      chunk_rem_q <= '0;
      chunk_idx_q <= '0;
      ref_tag_q <= '0;
      in_chunk_q <= 1'b0;
      short_q <= 1'b0;
      cur_kind_q <= EntData;
      cur_sgl_end_q <= 1'b0;
      cur_pfn_q <= '0;
      cur_pfn_next_q <= '0;
      cur_off_q <= '0;
      cur_rem_q <= '0;
      len_q <= '0;
      hdr_q <= '0;
    end else begin
      cur_pfn_next_q <= cur_pfn_q + 1'b1;
      cancel_q <= (state_q != StIdle) & cancel_i[job_q.tag];
      if (bind_ready_i) begin
        bind_q <= 1'b0;
      end
      if (evt_ready_i) begin
        evt_q <= 1'b0;
      end
      if (rel_i) begin
        rel_q <= 1'b1;
      end
      if (err_raise) begin
        evt_q <= 1'b1;
        erred_q <= 1'b1;
        evt_status_q <= '{
            dnr: (err_sc != ScDataXferError),
            more: 1'b0,
            crd: 2'b00,
            sct: SctGeneric,
            sc: err_sc
        };
      end

      unique case (state_q)
        StIdle: begin
          if (job_valid_i) begin
            state_q <= StSize;
            cancel_q <= 1'b0;
            erred_q <= 1'b0;
            rel_q <= 1'b0;
            bind_q <= job_i.to_host & ~job_i.fw_slot;
            cmd_rem_q <= job_i.host_len;
            chunk_idx_q <= '0;
            ref_tag_q <= job_i.ref_tag;
            in_chunk_q <= 1'b0;
            short_q <= 1'b0;
          end
        end
        StSize: begin
          only_first_q <= (job_q.host_len <= first_len);
          rest_q <= job_q.host_len - first_len;
          state_q <= StPages;
        end
        StPages: begin
          pages_q <= 21'(rest_q[31:PageOffW]) + 21'(rest_q[PageOffW-1:0] != '0);
          state_q <= (cmd_rem_q == '0) ? StMark : StSeed;
        end
        StSeed: begin
          state_q <= StSeed2;
        end
        StSeed2: begin
          state_q <= StLoad;
        end
        StLoad: begin
          if (pop) begin
            if (head.kind == EntBad || (load_empty && head.sgl_end)) begin
              state_q <= StSettle;
            end else if (load_ok) begin
              cur_kind_q <= head.kind;
              cur_sgl_end_q <= head.sgl_end;
              cur_pfn_q <= (head.kind == EntBucket) ? '0 : head.pfn;
              cur_off_q <= (head.kind == EntBucket) ? '0 : head.offset;
              cur_rem_q <= load_rem;
              state_q <= in_chunk_q ? StCalc : StChunk;
            end
          end
        end
        StChunk: begin
          if (!abort && (!read_chunks || hold_valid) && chunk_go) begin
            in_chunk_q <= 1'b1;
            short_q <= ~covered;
            chunk_rem_q <= chunk_bytes;
            hdr_q <= '0;
            hdr_q.chunk <= chunk_idx_q;
            hdr_q.last_chunk <= ~chunk_full | (cmd_rem_q == 32'(chunk_host));
            hdr_q.slot <= read_chunks ? hold.slot : job_q.fw_slot ? job_q.slot : '0;
            hdr_q.data_bytes <= chunk_data;
            hdr_q.host_bytes <= chunk_bytes;
            hdr_q.ref_tag <= ref_tag_q;
            state_q <= StCalc;
          end
        end
        StCalc: begin
          len_q   <= calc_len;
          state_q <= StEmit;
        end
        StEmit: begin
          if (seg_ready_i) begin
            cmd_rem_q   <= cmd_rem_q - 32'(len_q);
            cur_rem_q   <= cur_rem_q - 32'(len_q);
            chunk_rem_q <= chunk_rem_q - len_q;
            // A bit bucket has no address, so it stays at zero
            if (cur_kind_q == EntBucket) begin
              cur_off_q <= '0;
            end else if (emit_page_end) begin
              cur_off_q <= '0;
              cur_pfn_q <= cur_pfn_next_q;
            end else begin
              cur_off_q <= cur_off_q + PageOffW'(len_q);
            end
            if (emit_chunk_end) begin
              in_chunk_q  <= 1'b0;
              short_q     <= 1'b0;
              chunk_idx_q <= chunk_idx_q + 1'b1;
              ref_tag_q   <= ref_tag_q + ref_step;
            end
            if (emit_last) begin
              state_q <= StMark;
            end else if (emit_ent_done) begin
              state_q <= cur_sgl_end_q ? StSettle : StLoad;
            end else begin
              state_q <= emit_chunk_end ? StChunk : StCalc;
            end
          end
        end
        StSettle: begin
          // A read that stopped on its own error waits for the cancel, because
          // kh_media only stops handing over ready chunks once it sees it
          if (read_chunks && !cancel_q && !drain_i) begin
            settle_q <= ($clog2(SettleCycles + 1))'(SettleCycles);
          end else if (settle_q == '0) begin
            state_q <= StDrop;
          end else begin
            settle_q <= settle_q - 1'b1;
          end
        end
        StDrop: begin
          // Hand back each ready chunk that never started so its slot is freed,
          // the one already taken for a chunk without a segment first
          if (unsent_chunk) begin
            if (seg_ready_i) begin
              in_chunk_q <= 1'b0;
            end
          end else if (!hold_valid && !chunk_take) begin
            // A chunk taken in this cycle is still dropped before the end mark
            state_q <= StMark;
          end
        end
        StMark: begin
          if (seg_ready_i) begin
            state_q <= StWaitRel;
          end
        end
        StWaitRel: begin
          if ((rel_q || rel_i) && !list_busy && !queue_busy_i && !bind_q && !evt_q) begin
            state_q <= StIdle;
          end
        end
        default: begin
          state_q <= StIdle;
        end
      endcase

      // Stop at once on cancel, drain or an error
      if (abort || (err_raise && state_q inside {StLoad, StEmit})) begin
        state_q  <= StSettle;
        settle_q <= read_chunks ? ($clog2(SettleCycles + 1))'(SettleCycles) : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_i && state_q == StIdle) begin
      job_q <= job_i;
    end
  end

  // Fields used elsewhere or only in the other build
  logic unused_fields;
  assign unused_fields = ^{job_q.ref_tag, job_q.num_chunks, hold.walker, hold.tag};

  assign free_o = (state_q == StIdle) & ~clr_i;
  // Build the header of the offered segment. Tag, walker, direction and
  // firmware slot are the job's in every header, drops and end marks included.
  logic hdr_job;

  always_comb begin
    hdr_view = hdr_q;
    hdr_job  = 1'b1;
    if (state_q == StMark) begin
      hdr_view = '0;
      hdr_job  = 1'b0;
    end else if (state_q == StDrop && !unsent_chunk) begin
      hdr_view = '0;
      hdr_view.chunk = hold.chunk;
      hdr_view.last_chunk = hold.last_chunk;
      hdr_view.slot = hold.slot;
      hdr_job = 1'b0;
    end
    hdr_view.drop = (state_q == StDrop);
    hdr_view.tag = job_q.tag;
    hdr_view.walker = WalkerW'(Index);
    hdr_view.fw_slot = job_q.fw_slot;
    hdr_view.to_host = job_q.to_host;
    hdr_view.fmt = hdr_job ? job_q.fmt : '0;
    hdr_view.pract = hdr_job & job_q.pract;
    hdr_view.prchk = hdr_job ? job_q.prchk : '0;
    hdr_view.app_tag = hdr_job ? job_q.app_tag : '0;
    hdr_view.app_mask = hdr_job ? job_q.app_mask : '0;
  end

  // Offer the segment from the walk state. The output stage of kh_ptrwalk is
  // the only register on the way, and a stop withdraws an offer not yet taken.
  always_comb begin
    seg_o = '0;
    seg_o.tag = job_q.tag;
    seg_o.walker = WalkerW'(Index);
    seg_o.hdr = hdr_view;
    unique case (state_q)
      StEmit: begin
        seg_o.pfn = cur_pfn_q;
        seg_o.offset = cur_off_q;
        seg_o.len = len_q;
        seg_o.bit_bucket = (cur_kind_q == EntBucket);
        seg_o.chunk_start = (chunk_rem_q == hdr_q.host_bytes);
        seg_o.chunk_end = emit_chunk_end;
        seg_o.last = emit_last;
      end
      StDrop: begin
        seg_o.chunk_start = 1'b1;
        seg_o.chunk_end   = 1'b1;
      end
      StMark: begin
        seg_o.end_mark = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // Hold the end mark until the error event has left the unit, because
  // kh_cmdctx must see a command's error before its last done event. Hold it
  // also until every list read has its last beat, because the done event
  // that follows the end mark lets the command complete, and the host may
  // then reuse its lists.
  assign seg_valid_o = (state_q == StEmit) & ~abort |
                       (state_q == StDrop) & (unsent_chunk | hold_valid) |
                       (state_q == StMark) & ~evt_q & ~evt_held_i & ~list_busy;
  assign bind_valid_o = bind_q;
  assign tag_o = job_q.tag;
  assign evt_valid_o = evt_q;
  assign evt_status_o = evt_status_q;
  assign busy_o = (state_q != StIdle) | list_busy | queue_busy_i | bind_q | evt_q;

`ifndef SYNTHESIS
  // Segments are taken only when offered
  assert property (@(posedge clk_i) disable iff (!rst_ni) seg_ready_i |-> seg_valid_o);

  // Reserved entries never overflow, and the head queue always has room
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q <= UsedW'(Slots));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i || job_start)
    head_push |-> head_ready);

  // Seeds never meet an entry from the queue
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(seed_push && queue_valid_i));

  // A new job only lands on an idle walker
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i |-> state_q == StIdle);

  // The end mark waits for the error event
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    seg_valid_o && seg_o.end_mark |-> !evt_q && !evt_held_i);

  // No end mark while a list read of the walker is out
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    seg_valid_o && seg_o.end_mark |-> !list_busy);

  // Inside a chunk that opened covered, the held entries still cover the rest
  // of it, so the walker never waits for a list read there
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    in_chunk_q && !short_q && state_q inside {StLoad, StCalc, StEmit} |-> covered);

  // Release only after the end mark
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_i |-> state_q == StWaitRel);

  // Ready chunks come in chunk order
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StChunk && read_chunks && hold_valid |-> hold.chunk == chunk_idx_q);

  // Segments respect pages and chunks
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_o && !seg_o.end_mark && !seg_o.hdr.drop |->
    seg_o.len != '0 && (32'(seg_o.offset) + 32'(seg_o.len)) <= PageBytes);
`endif

endmodule

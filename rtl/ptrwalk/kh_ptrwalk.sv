// Data pointer walkers

module kh_ptrwalk
  import kh_pkg::*;
  import kh_ptrwalk_defs_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type job_t = kh_pkg::kh_walk_job_t,
    parameter type bind_t = kh_pkg::kh_walker_bind_t,
    parameter type chunk_t = kh_pkg::kh_rd_chunk_t,
    parameter type seg_t = kh_pkg::kh_seg_t,
    parameter type rel_t = kh_pkg::kh_walker_rel_t,
    parameter type evt_t = kh_pkg::kh_evt_t,
    parameter type rd_req_t = kh_pkg::axi_rd_req_t,
    parameter type rd_rsp_t = kh_pkg::axi_rd_rsp_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clr_i,
    output logic                          busy_o,
    input  kh_pm_ctl_t                    pm_ctl_i,
    input  logic       [Cfg.num_tags-1:0] cancel_i,

    // Jobs from kh_cmdctx
    input  job_t walk_job_i,
    input  logic walk_job_valid_i,
    output logic walk_job_ready_o,

    // Read binding and ready chunks with kh_media
    output bind_t  walker_bind_o,
    output logic   walker_bind_valid_o,
    input  logic   walker_bind_ready_i,
    input  chunk_t rd_chunk_i,
    input  logic   rd_chunk_valid_i,
    output logic   rd_chunk_ready_o,
    output logic [(1<<WalkerW)-1:0] rd_chunk_room_o,

    // Segments
    output seg_t seg_rd_o,
    output logic seg_rd_valid_o,
    input  logic seg_rd_ready_i,
    output seg_t seg_wr_o,
    output logic seg_wr_valid_o,
    input  logic seg_wr_ready_i,

    // Walker release
    input  rel_t rel_rd_i,
    input  logic rel_rd_valid_i,
    output logic rel_rd_ready_o,
    input  rel_t rel_wr_i,
    input  logic rel_wr_valid_i,
    output logic rel_wr_ready_o,

    // List fetches
    output rd_req_t axi_rd_req_o,
    input  rd_rsp_t axi_rd_rsp_i,

    // Errors
    output evt_t evt_o,
    output logic evt_valid_o,
    input  logic evt_ready_i
);

  localparam int unsigned NumWalkers = Cfg.walkers;
  localparam int unsigned IdxW = (NumWalkers > 1) ? $clog2(NumWalkers) : 1;

  logic       [NumWalkers-1:0]                free;
  logic       [NumWalkers-1:0]                start;
  logic       [NumWalkers-1:0]                bind_valid;
  logic       [NumWalkers-1:0][     TagW-1:0] walker_tag;
  logic       [NumWalkers-1:0]                bind_ready;
  logic       [NumWalkers-1:0]                chunk_ready;
  seg_t       [NumWalkers-1:0]                seg;
  logic       [NumWalkers-1:0]                seg_valid;
  logic       [NumWalkers-1:0]                seg_ready;
  logic       [NumWalkers-1:0]                rel;
  axi_ax_t    [NumWalkers-1:0]                ar;
  logic       [NumWalkers-1:0]                ar_valid;
  logic       [NumWalkers-1:0]                ar_ready;
  row_req_t   [NumWalkers-1:0]                row_req;
  row_rsp_t   [NumWalkers-1:0]                row_rsp;
  follow_t                                    follow;
  logic       [NumWalkers-1:0][    HeldW-1:0] held_add;
  ent_t                                       push_ent;
  logic       [NumWalkers-1:0]                walker_evt_valid;
  kh_status_t [NumWalkers-1:0]                walker_evt_status;
  logic       [NumWalkers-1:0]                walker_evt_ready;
  logic       [NumWalkers-1:0]                walker_evt_held;
  logic       [NumWalkers-1:0]                walker_busy;
  logic       [NumWalkers-1:0]                queue_valid;
  ent_t                                       queue_ent;
  logic       [NumWalkers-1:0][QueueCntW-1:0] queue_count;
  logic       [NumWalkers-1:0]                queue_busy;
  logic       [NumWalkers-1:0]                queue_en;
  logic       [NumWalkers-1:0][ HeadCntW-1:0] head_count;

  // --------------------------------------------------------------------------
  // Job dispatch
  // --------------------------------------------------------------------------

  logic       [      IdxW-1:0]                free_idx;
  logic                                       free_any;

  // Pick the lowest idle walker
  always_comb begin
    free_idx = '0;
    free_any = 1'b0;
    for (int w = NumWalkers - 1; w >= 0; w--) begin
      if (free[w]) begin
        free_idx = IdxW'(w);
        free_any = 1'b1;
      end
    end
  end

  assign walk_job_ready_o = free_any & ~pm_ctl_i.drain & ~clr_i;

  // Register the drain where it enters, because it stops every walker and
  // fans out to their entry counts. The job port still refuses a job in the
  // first drain cycle.
  logic drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
    end else if (clr_i) begin
      drain_q <= 1'b0;
    end else begin
      drain_q <= pm_ctl_i.drain;
    end
  end

  for (genvar w = 0; w < NumWalkers; w++) begin : g_start
    assign start[w] = walk_job_valid_i & walk_job_ready_o & (free_idx == IdxW'(w));
  end

  // --------------------------------------------------------------------------
  // List read data
  // --------------------------------------------------------------------------

  // Register R at the port, so the beat decode starts from a flop. R is never
  // held back, so no skid is needed.
  logic   r_valid_q;
  axi_r_t r_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else if (clr_i) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= axi_rd_rsp_i.r_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi_rd_rsp_i.r_valid) begin
      r_q <= axi_rd_rsp_i.r;
    end
  end

  // --------------------------------------------------------------------------
  // Walkers
  // --------------------------------------------------------------------------

  assign rd_chunk_ready_o = chunk_ready[rd_chunk_i.walker[IdxW-1:0]];
  assign rel_rd_ready_o   = ~clr_i;
  for (genvar w = NumWalkers; w < (1 << WalkerW); w++) begin : g_room_unused
    assign rd_chunk_room_o[w] = 1'b1;
  end
  assign rel_wr_ready_o   = ~clr_i;

  for (genvar w = 0; w < NumWalkers; w++) begin : g_walker
    assign rel[w] = (rel_rd_valid_i & rel_rd_ready_o & (rel_rd_i.walker == WalkerW'(w))) |
                    (rel_wr_valid_i & rel_wr_ready_o & (rel_wr_i.walker == WalkerW'(w)));

    kh_ptrwalk_walker #(
        .Cfg  (Cfg),
        .Index(w)
    ) u_walker (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clr_i        (clr_i),
        .job_valid_i  (start[w]),
        .job_i        (walk_job_i),
        .free_o       (free[w]),
        .cancel_i     (cancel_i),
        .drain_i      (drain_q),
        .bind_valid_o (bind_valid[w]),
        .tag_o        (walker_tag[w]),
        .bind_ready_i (bind_ready[w]),
        .chunk_valid_i(rd_chunk_valid_i & (rd_chunk_i.walker == WalkerW'(w))),
        .chunk_i      (rd_chunk_i),
        .chunk_ready_o(chunk_ready[w]),
        .chunk_room_o (rd_chunk_room_o[w]),
        .seg_o        (seg[w]),
        .seg_valid_o  (seg_valid[w]),
        .seg_ready_i  (seg_ready[w]),
        .rel_i        (rel[w]),
        .ar_o         (ar[w]),
        .ar_valid_o   (ar_valid[w]),
        .ar_ready_i   (ar_ready[w]),
        .r_i          (r_q),
        .row_req_o    (row_req[w]),
        .row_rsp_i    (row_rsp[w]),
        .follow_i     (follow),
        .held_add_i   (held_add[w]),
        .link_drop_i  (row_rsp[w].push & (push_ent.kind == EntSkip)),
        .queue_valid_i(queue_valid[w]),
        .queue_ent_i  (queue_ent),
        .queue_count_i(queue_count[w]),
        .queue_busy_i (queue_busy[w]),
        .queue_en_o   (queue_en[w]),
        .head_count_o (head_count[w]),
        .evt_valid_o  (walker_evt_valid[w]),
        .evt_status_o (walker_evt_status[w]),
        .evt_ready_i  (walker_evt_ready[w]),
        .evt_held_i   (walker_evt_held[w]),
        .busy_o       (walker_busy[w])
    );
  end

  // List beat rows of every walker
  kh_ptrwalk_rows #(
      .Cfg(Cfg)
  ) u_rows (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (clr_i),
      .r_valid_i (r_valid_q),
      .r_i       (r_q),
      .req_i     (row_req),
      .rsp_o     (row_rsp),
      .follow_o  (follow),
      .held_add_o(held_add),
      .push_ent_o(push_ent)
  );

  // Queue each decoded entry for its walker, except a link, whose next group
  // the list unit has already started
  logic            queue_push;
  logic [IdxW-1:0] queue_walker;

  always_comb begin
    queue_push   = 1'b0;
    queue_walker = '0;
    for (int w = 0; w < NumWalkers; w++) begin
      if (row_rsp[w].push) begin
        queue_push   = push_ent.kind != EntSkip;
        queue_walker = IdxW'(w);
      end
    end
  end

  kh_ptrwalk_queue #(
      .Cfg(Cfg)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .reset_i      (start),
      .push_i       (queue_push),
      .push_walker_i(queue_walker),
      .push_ent_i   (push_ent),
      .enable_i     (queue_en),
      .head_count_i (head_count),
      .out_valid_o  (queue_valid),
      .out_ent_o    (queue_ent),
      .count_o      (queue_count),
      .busy_o       (queue_busy)
  );

  // --------------------------------------------------------------------------
  // Segment outputs, one register per direction
  // --------------------------------------------------------------------------

  logic [           1:0]                 out_valid_q;
  seg_t [           1:0]                 out_q;
  logic [           1:0]                 out_free;
  logic [           1:0][NumWalkers-1:0] out_req;
  logic [           1:0][NumWalkers-1:0] out_gnt;
  logic [           1:0][      IdxW-1:0] out_idx;
  logic [           1:0]                 out_load;
  logic [           1:0]                 lock_q;
  logic [           1:0][      IdxW-1:0] lock_walker_q;
  logic [NumWalkers-1:0]                 sent_q;
  logic [           1:0][NumWalkers-1:0] pass;

  assign out_free[0] = ~out_valid_q[0] | seg_rd_ready_i;
  assign out_free[1] = ~out_valid_q[1] | seg_wr_ready_i;

  for (genvar d = 0; d < 2; d++) begin : g_out
    // Keep each chunk whole on its channel. kh_dmawr serves one chunk at a time,
    // and kh_dmard drains a chunk from its first burst, so neither may be offered
    // another walker's segment while it waits inside a chunk. kh_dmawr drops the
    // end marks of walkers it is not serving, so those may pass toward the host.
    for (genvar w = 0; w < NumWalkers; w++) begin : g_req
      if (d == 1) begin : g_pass_mark
        assign pass[d][w] = ~lock_q[d] | (lock_walker_q[d] == IdxW'(w)) |
                            (seg[w].end_mark & sent_q[w]);
      end else begin : g_pass
        assign pass[d][w] = ~lock_q[d] | (lock_walker_q[d] == IdxW'(w));
      end
      assign out_req[d][w] = seg_valid[w] & (seg[w].hdr.to_host == 1'(d)) & pass[d][w];
    end

    kh_rr_arb #(
        .N(NumWalkers)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (out_req[d]),
        .gnt_o    (out_gnt[d]),
        .gnt_idx_o(out_idx[d]),
        .advance_i(out_load[d])
    );

    assign out_load[d] = out_free[d] & (|out_req[d]) & ~clr_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q[d] <= 1'b0;
      end else if (clr_i) begin
        out_valid_q[d] <= 1'b0;
      end else if (out_free[d]) begin
        out_valid_q[d] <= out_load[d];
      end
    end

    always_ff @(posedge clk_i) begin
      if (out_load[d]) begin
        out_q[d] <= seg[out_idx[d]];
      end
    end

    // Lock the channel from a chunk start to its chunk end or end mark
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lock_q[d] <= 1'b0;
        lock_walker_q[d] <= '0;
      end else if (clr_i) begin
        lock_q[d] <= 1'b0;
        lock_walker_q[d] <= '0;
      end else if (out_load[d] && (!lock_q[d] || out_idx[d] == lock_walker_q[d])) begin
        if (seg[out_idx[d]].end_mark || seg[out_idx[d]].chunk_end) begin
          lock_q[d] <= 1'b0;
        end else if (seg[out_idx[d]].chunk_start) begin
          lock_q[d] <= 1'b1;
          lock_walker_q[d] <= out_idx[d];
        end
      end
    end

    // Note the walkers that have sent a segment of their command
    if (d == 1) begin : g_sent
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          sent_q <= '0;
        end else if (clr_i) begin
          sent_q <= '0;
        end else if (out_load[d]) begin
          sent_q[out_idx[d]] <= ~seg[out_idx[d]].end_mark;
        end
      end
    end
  end

  for (genvar w = 0; w < NumWalkers; w++) begin : g_seg_ready
    assign seg_ready[w] = (out_load[0] & out_gnt[0][w]) | (out_load[1] & out_gnt[1][w]);
  end

  assign seg_rd_o = out_q[0];
  assign seg_rd_valid_o = out_valid_q[0];
  assign seg_wr_o = out_q[1];
  assign seg_wr_valid_o = out_valid_q[1];

  // --------------------------------------------------------------------------
  // Bind, event and AR outputs
  // --------------------------------------------------------------------------

  logic  [NumWalkers-1:0] bind_gnt;
  logic  [      IdxW-1:0] bind_idx;
  logic                   bind_load;
  logic                   bind_valid_q;
  bind_t                  bind_q;

  kh_rr_arb #(
      .N(NumWalkers)
  ) u_bind_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (bind_valid),
      .gnt_o    (bind_gnt),
      .gnt_idx_o(bind_idx),
      .advance_i(bind_load)
  );

  assign bind_load  = (~bind_valid_q | walker_bind_ready_i) & (|bind_valid) & ~clr_i;
  assign bind_ready = bind_gnt & {NumWalkers{bind_load}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_valid_q <= 1'b0;
    end else if (clr_i) begin
      bind_valid_q <= 1'b0;
    end else if (!bind_valid_q || walker_bind_ready_i) begin
      bind_valid_q <= bind_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bind_load) begin
      bind_q.tag <= walker_tag[bind_idx];
      bind_q.walker <= WalkerW'(bind_idx);
    end
  end

  assign walker_bind_o = bind_q;
  assign walker_bind_valid_o = bind_valid_q;

  logic [NumWalkers-1:0] evt_gnt;
  logic [      IdxW-1:0] evt_idx;
  logic                  evt_load;
  logic                  evt_valid_q;
  logic [      IdxW-1:0] evt_walker_q;
  evt_t                  evt_q;

  kh_rr_arb #(
      .N(NumWalkers)
  ) u_evt_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (walker_evt_valid),
      .gnt_o    (evt_gnt),
      .gnt_idx_o(evt_idx),
      .advance_i(evt_load)
  );

  assign evt_load = (~evt_valid_q | evt_ready_i) & (|walker_evt_valid) & ~clr_i;
  assign walker_evt_ready = evt_gnt & {NumWalkers{evt_load}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
    end else if (clr_i) begin
      evt_valid_q <= 1'b0;
    end else if (!evt_valid_q || evt_ready_i) begin
      evt_valid_q <= evt_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (evt_load) begin
      evt_walker_q <= evt_idx;
      evt_q.kind <= EvError;
      evt_q.tag <= walker_tag[evt_idx];
      evt_q.status <= walker_evt_status[evt_idx];
    end
  end

  assign evt_o = evt_q;
  assign evt_valid_o = evt_valid_q;

  // Note whose event waits in the output register
  for (genvar w = 0; w < NumWalkers; w++) begin : g_evt_held
    assign walker_evt_held[w] = evt_valid_q & (evt_walker_q == IdxW'(w));
  end

  logic    [NumWalkers-1:0] ar_gnt;
  logic    [      IdxW-1:0] ar_idx;
  logic                     ar_load;
  logic                     ar_valid_q;
  axi_ax_t                  ar_q;

  kh_rr_arb #(
      .N(NumWalkers)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ar_valid),
      .gnt_o    (ar_gnt),
      .gnt_idx_o(ar_idx),
      .advance_i(ar_load)
  );

  // Take a group only into an empty stage, so the list units issue from
  // their own flops and not from the host's AR ready. List reads are rare, so
  // one AR every second cycle is enough.
  assign ar_load  = ~ar_valid_q & (|ar_valid) & ~clr_i;
  assign ar_ready = ar_gnt & {NumWalkers{ar_load}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (clr_i) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (axi_rd_rsp_i.ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_q <= ar[ar_idx];
    end
  end

  // R is never held back because each group has its slots reserved
  always_comb begin
    axi_rd_req_o = '0;
    axi_rd_req_o.ar = ar_q;
    axi_rd_req_o.ar_valid = ar_valid_q;
    axi_rd_req_o.r_ready = 1'b1;
  end

  // The release names its walker, the tag only helps debug
  logic unused_fields;
  assign unused_fields = ^{pm_ctl_i.stop_fetch, pm_ctl_i.flr, pm_ctl_i.quiesced, rel_rd_i.tag,
                           rel_wr_i.tag};

  assign busy_o = (|walker_busy) | (|out_valid_q) | bind_valid_q | evt_valid_q | ar_valid_q |
                  r_valid_q;

`ifndef SYNTHESIS
  // Channels hold until taken or cleared
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    seg_rd_valid_o && !seg_rd_ready_i |=> seg_rd_valid_o && $stable(
      seg_rd_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    seg_wr_valid_o && !seg_wr_ready_i |=> seg_wr_valid_o && $stable(
      seg_wr_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    walker_bind_valid_o && !walker_bind_ready_i |=> walker_bind_valid_o && $stable(
      walker_bind_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(
      evt_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rd_req_o.ar_valid && !axi_rd_rsp_i.ar_ready |=>
    axi_rd_req_o.ar_valid && $stable(
      axi_rd_req_o.ar
  ));

  // Inputs hold until taken, except that a clear withdraws them
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_job_valid_i && !walk_job_ready_o && !clr_i |=> walk_job_valid_i && $stable(
      walk_job_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_chunk_valid_i && !rd_chunk_ready_o && !clr_i |=> rd_chunk_valid_i && $stable(
      rd_chunk_i
  ));

  // Drop segments only go toward the host
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_rd_valid_o |-> !seg_rd_o.hdr.drop && !seg_rd_o.bit_bucket);

  // An error event is taken before the end mark of its command is offered
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    seg_rd_valid_o && seg_rd_o.end_mark |->
    !walker_evt_valid[seg_rd_o.walker[IdxW-1:0]] &&
    !(evt_valid_o && evt_o.tag == seg_rd_o.tag));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    seg_wr_valid_o && seg_wr_o.end_mark |->
    !walker_evt_valid[seg_wr_o.walker[IdxW-1:0]] &&
    !(evt_valid_o && evt_o.tag == seg_wr_o.tag));

  // List reads only come back to a walker that exists
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rd_rsp_i.r_valid |-> 32'(axi_rd_rsp_i.r.id[2:1]) < NumWalkers);
`endif

endmodule

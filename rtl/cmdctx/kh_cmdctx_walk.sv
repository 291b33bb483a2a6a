// Walk job order and store

module kh_cmdctx_walk
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic drain_i,

    // Entry commit
    input logic            commit_i,
    input logic [TagW-1:0] commit_tag_i,

    // Stored walk jobs
    input logic         jram_wr_i,
    input kh_walk_job_t jram_job_i,

    // Ready marks from the S2 of the tag state pipeline
    input logic            mark_valid_i,
    input logic            rd_mark_i,
    input logic            wr_mark_i,
    input logic [TagW-1:0] mark_tag_i,

    input logic [Cfg.num_tags-1:0] cancel_i,

    // Pick at S0: a walk job, or in a drain a ready Read handed over once
    input  logic            pipe_busy_i,
    output logic            want_o,
    output logic [TagW-1:0] pick_tag_o,
    input  logic            take_i,

    // Job read at S1 and offered if S2 still finds it wanted
    input logic            load_i,
    input logic [TagW-1:0] load_tag_i,
    input logic            send_i,

    output kh_walk_job_t job_o,
    output logic         valid_o,
    input  logic         ready_i,

    output logic busy_o,
    output logic rd_busy_o
);

  localparam int unsigned NumTags = Cfg.num_tags;

  // Stored walk job, without the fields that are fixed for I/O commands
  typedef struct packed {
    logic              to_host;
    logic              sgl;
    logic [HaddrW-1:0] dptr1;
    logic [HaddrW-1:0] dptr2;
    logic [LenW-1:0]   host_len;
    kh_fmt_t           fmt;
    logic              pract;
    logic [2:0]        prchk;
    logic [31:0]       ref_tag;
    logic [15:0]       app_tag;
    logic [15:0]       app_mask;
    logic [ChunkW-1:0] num_chunks;
  } rd_job_t;

  localparam int unsigned JobW = $bits(rd_job_t);

  logic [NumTags-1:0] rd_ready_q, rd_ready_d;
  logic [NumTags-1:0] wr_ready_q, wr_ready_d;
  logic [NumTags-1:0] queued_q, queued_d;
  logic [NumTags-1:0] rd_queued_q, rd_queued_d;

  logic                    rq_head_valid;
  logic         [TagW-1:0] rq_head;
  logic                    rq_empty;
  logic                    rq_ok;
  logic                    rq_drop;
  logic                    rq_pop;
  logic                    rq_push;
  logic                    rd_pick;
  logic                    wq_head_valid;
  logic         [TagW-1:0] wq_head;
  logic                    wq_empty;
  logic                    wq_ok;
  logic                    wq_drop;
  logic                    wq_pop;
  logic                    wq_push;
  logic                    wr_turn_q;
  logic                    iss_want;
  logic                    check_want;
  logic                    pick_write;
  logic                    iss_write;
  logic         [TagW-1:0] c0_idx;
  logic                    c0_valid_q;
  kh_walk_job_t            c0_job_q;
  logic         [JobW-1:0] jram_rdata;
  rd_job_t                 jram_wjob;
  rd_job_t                 jram_rjob;

  // Queue Write and DSM walk jobs in the order they were marked
  // A tag is queued at most once. A mark for a tag whose old entry is still
  // queued reuses that entry, which the head check below accepts. The marks
  // come from the S2 operation, which is held after its pass, so the push also
  // needs the stage valid.
  assign wq_push = mark_valid_i && wr_mark_i && !clr_i &&
      (!queued_q[mark_tag_i] || (wq_pop && wq_head == mark_tag_i));

  kh_cmdctx_tagq #(
      .T    (logic [TagW-1:0]),
      .Depth(NumTags)
  ) u_walk_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .push_i      (wq_push),
      .push_data_i (mark_tag_i),
      .head_valid_o(wq_head_valid),
      .head_o      (wq_head),
      .pop_i       (wq_pop),
      .empty_o     (wq_empty)
  );

  // Queue Reads in the order their chunk 0 became ready
  // As in the Write queue, a tag is queued at most once, and a stale entry
  // left by a cancelled Read serves the tag's next Read once it is ready.
  assign rq_push = mark_valid_i && rd_mark_i && !clr_i &&
      (!rd_queued_q[mark_tag_i] || (rq_pop && rq_head == mark_tag_i));

  kh_cmdctx_tagq #(
      .T    (logic [TagW-1:0]),
      .Depth(NumTags)
  ) u_read_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .push_i      (rq_push),
      .push_data_i (mark_tag_i),
      .head_valid_o(rq_head_valid),
      .head_o      (rq_head),
      .pop_i       (rq_pop),
      .empty_o     (rq_empty)
  );

  // Issue a walk job, Write queue and Reads in turn
  // A queue head whose command no longer waits for it, because it was
  // cancelled or its tag was reused, is dropped without a slot. In a drain no
  // job is sent, and each ready Read is handed to the pipeline once so that
  // the imply rule can end its host phase.
  assign wq_ok = wr_ready_q[wq_head] && !cancel_i[wq_head];
  assign rq_ok = rd_ready_q[rq_head] && !cancel_i[rq_head];
  assign rd_pick = rq_head_valid && rq_ok;
  assign iss_want = !pipe_busy_i && !c0_valid_q && !drain_i && !clr_i &&
      ((wq_head_valid && wq_ok) || rd_pick);
  assign check_want = !pipe_busy_i && drain_i && !clr_i && rd_pick;
  assign pick_write = wq_head_valid && wq_ok && (!rd_pick || wr_turn_q);
  assign iss_write = pick_write && !drain_i;
  assign c0_idx = iss_write ? wq_head : rq_head;
  assign wq_drop = wq_head_valid && !wq_ok && !drain_i && !clr_i;
  assign wq_pop = (take_i && iss_write) || wq_drop;

  // Drop a Read queue head that was cancelled or whose tag moved on, drain or not
  assign rq_drop = rq_head_valid && !rq_ok && !clr_i;
  assign rq_pop = (take_i && !iss_write) || rq_drop;

  assign want_o = iss_want || check_want;
  assign pick_tag_o = c0_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_turn_q <= 1'b0;
    end else if (clr_i) begin
      wr_turn_q <= 1'b0;
    end else if (take_i && !drain_i) begin
      wr_turn_q <= !pick_write;
    end
  end

  // Update the ready and queued flops
  always_comb begin
    rd_ready_d  = rd_ready_q;
    wr_ready_d  = wr_ready_q;
    queued_d    = queued_q;
    rd_queued_d = rd_queued_q;

    // New command
    if (commit_i) begin
      rd_ready_d[commit_tag_i] = 1'b0;
      wr_ready_d[commit_tag_i] = 1'b0;
    end

    // Picked or dropped walk jobs
    if (take_i && !iss_write) begin
      rd_ready_d[rq_head] = 1'b0;
    end
    if (rq_pop) begin
      rd_queued_d[rq_head] = 1'b0;
    end
    if (wq_pop) begin
      wr_ready_d[wq_head] = 1'b0;
      queued_d[wq_head]   = 1'b0;
    end

    // Marks at S2
    if (mark_valid_i) begin
      if (rd_mark_i) begin
        rd_ready_d[mark_tag_i] = 1'b1;
      end
      if (wr_mark_i) begin
        wr_ready_d[mark_tag_i] = 1'b1;
      end
    end
    if (wq_push) begin
      queued_d[mark_tag_i] = 1'b1;
    end
    if (rq_push) begin
      rd_queued_d[mark_tag_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ready_q  <= '0;
      wr_ready_q  <= '0;
      queued_q    <= '0;
      rd_queued_q <= '0;
    end else if (clr_i) begin
      rd_ready_q  <= '0;
      wr_ready_q  <= '0;
      queued_q    <= '0;
      rd_queued_q <= '0;
    end else begin
      rd_ready_q  <= rd_ready_d;
      wr_ready_q  <= wr_ready_d;
      queued_q    <= queued_d;
      rd_queued_q <= rd_queued_d;
    end
  end

  // Job RAM for walk jobs not yet sent
  assign jram_wjob = '{
          to_host: jram_job_i.to_host,
          sgl: jram_job_i.sgl,
          dptr1: jram_job_i.dptr1,
          dptr2: jram_job_i.dptr2,
          host_len: jram_job_i.host_len,
          fmt: jram_job_i.fmt,
          pract: jram_job_i.pract,
          prchk: jram_job_i.prchk,
          ref_tag: jram_job_i.ref_tag,
          app_tag: jram_job_i.app_tag,
          app_mask: jram_job_i.app_mask,
          num_chunks: jram_job_i.num_chunks
      };

  // The entry commit owns S0 in its cycle, so a pick never meets the write
  kh_sram_sp #(
      .Width(JobW),
      .Depth(NumTags)
  ) u_job_ram (
      .clk_i  (clk_i),
      .en_i   (jram_wr_i || (take_i && !drain_i)),
      .we_i   (jram_wr_i),
      .addr_i (jram_wr_i ? jram_job_i.tag : c0_idx),
      .wdata_i(jram_wjob),
      .rdata_o(jram_rdata)
  );

  assign jram_rjob = rd_job_t'(jram_rdata);

  // Take the job at S1 and offer it if S2 still finds it wanted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c0_valid_q <= 1'b0;
    end else if (clr_i) begin
      c0_valid_q <= 1'b0;
    end else begin
      if (send_i) begin
        c0_valid_q <= 1'b1;
      end else if (ready_i) begin
        c0_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      c0_job_q <= '{
          tag: load_tag_i,
          to_host: jram_rjob.to_host,
          sgl: jram_rjob.sgl,
          dptr1: jram_rjob.dptr1,
          dptr2: jram_rjob.dptr2,
          host_len: jram_rjob.host_len,
          fmt: jram_rjob.fmt,
          pract: jram_rjob.pract,
          prchk: jram_rjob.prchk,
          ref_tag: jram_rjob.ref_tag,
          app_tag: jram_rjob.app_tag,
          app_mask: jram_rjob.app_mask,
          fw_slot: 1'b0,
          slot: '0,
          num_chunks: jram_rjob.num_chunks
      };
    end
  end

  assign valid_o = c0_valid_q;
  assign job_o = c0_job_q;

  // Work of the unit outside a drain, and the Read queue, which empties in a drain too
  assign busy_o = c0_valid_q || !wq_empty;
  assign rd_busy_o = !rq_empty;

  // Sink fields that are fixed for I/O commands
  logic unused_fields;
  assign unused_fields = ^{jram_job_i.fw_slot, jram_job_i.slot};

`ifndef SYNTHESIS
  // Walk jobs are held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    valid_o && !ready_i |=> valid_o && $stable(
      job_o
  ));

  // A marked Write or DSM walk job has its tag queued
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_ready_q & ~queued_q) == '0);

  // A ready Read that is not cancelled has its tag queued
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_ready_q & ~cancel_i & ~rd_queued_q) == '0);

  // Reads and Writes are marked on their own vectors
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_ready_q & wr_ready_q) == '0);

  // The job RAM is never read and written in one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(jram_wr_i && take_i && !drain_i));

  // A Write walk queue head that cannot go is dropped within a cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    wq_head_valid && !wq_ok && !drain_i |-> wq_pop);

  // A Read queue head that cannot go is dropped, drain or not
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    rq_head_valid && !rq_ok |-> rq_pop);
`endif

endmodule

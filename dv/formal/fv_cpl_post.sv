// Completion posting drain bound

module fv_cpl_post
  import kh_pkg::*;
#(
    localparam kh_cfg_t Cfg = fv_pkg::fv_cfg(
        .num_tags(4),
        .admin_tags(1),
        .walkers(2),
        .walker_reserve(1)
    ),
    localparam int unsigned Bursts = 4,
    localparam int unsigned BurstIdxW = $clog2(Bursts),
    localparam int unsigned MergeW = $clog2(Cfg.cpl_merge + 1),
    localparam int unsigned TagIdxW = $clog2(Cfg.num_tags),
    localparam int unsigned NumQ = Cfg.num_queues,
    localparam int unsigned DrainBound = 20
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 desc_valid_i,
    input logic [BurstIdxW-1:0] desc_burst_i,
    input logic [          0:0] desc_cq_i,
    input logic [   MergeW-1:0] desc_count_i,
    input logic [  TagIdxW-1:0] desc_first_tag_i,
    input logic [          7:0] desc_tail_i,
    input logic                 desc_ien_i,
    input logic [  TagIdxW-1:0] next_rdata_i
);

  logic desc_ready;
  logic walk_rd;
  logic [TagIdxW-1:0] walk_tag;
  logic walk_done;
  logic [QidW-1:0] walk_cqid;
  logic walk_more;
  logic [TagIdxW-1:0] walk_head;
  logic release_valid;
  logic [BurstIdxW-1:0] release_burst;
  logic halt;
  logic [QidW-1:0] halt_cqid;
  axi_wr_req_t axi_wr_req;
  axi_wr_rsp_t axi_wr_rsp;
  kh_tag_ret_t tag_ret;
  logic tag_ret_valid;
  kh_tag_ret_t sq_ret;
  logic sq_ret_valid;
  kh_irq_evt_t irq_evt;
  logic irq_evt_valid;
  logic busy;

  // Every consumer and the host take each transfer at once, and no completion is dropped at intake
  kh_cpl_post #(
      .Cfg   (Cfg),
      .Bursts(Bursts)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (1'b0),
      .desc_valid_i    (desc_valid_i),
      .desc_ready_o    (desc_ready),
      .desc_free_o     (),
      .desc_burst_i    (desc_burst_i),
      .desc_cqid_i     (QidW'(desc_cq_i)),
      .desc_count_i    (desc_count_i),
      .desc_first_tag_i(desc_first_tag_i),
      .desc_more_i     (1'b0),
      .desc_tail_i     (QptrW'(desc_tail_i)),
      .desc_phase_i    (1'b1),
      .desc_pfn_low_i  ('0),
      .desc_pfn_high_i ('0),
      .desc_vector_i   ('0),
      .desc_ien_i      (desc_ien_i),
      .walk_rd_o       (walk_rd),
      .walk_tag_o      (walk_tag),
      .next_rdata_i    (next_rdata_i),
      .stage_dw0_i     ('0),
      .stage_sqhd_i    ('0),
      .stage_sqid_i    ('0),
      .stage_cid_i     ('0),
      .stage_status_i  ('0),
      .walk_done_o     (walk_done),
      .walk_cqid_o     (walk_cqid),
      .walk_more_o     (walk_more),
      .walk_head_o     (walk_head),
      .release_o       (release_valid),
      .release_burst_o (release_burst),
      .halt_o          (halt),
      .halt_cqid_o     (halt_cqid),
      .axi_wr_req_o    (axi_wr_req),
      .axi_wr_rsp_i    (axi_wr_rsp),
      .tb_now_i        ('0),
      .tag_ret_o       (tag_ret),
      .tag_ret_valid_o (tag_ret_valid),
      .tag_ret_ready_i (1'b1),
      .sq_ret_o        (sq_ret),
      .sq_ret_valid_o  (sq_ret_valid),
      .sq_ret_ready_i  (1'b1),
      .irq_evt_o       (irq_evt),
      .irq_evt_valid_o (irq_evt_valid),
      .irq_evt_ready_i (1'b1),
      .drop_valid_i    (1'b0),
      .drop_ready_o    (),
      .drop_tag_i      ('0),
      .drop_sqid_i     ('0),
      .busy_o          (busy)
  );

  logic init_q = 1'b1;

  // Start in reset and stay out of it
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // kh_cpl pushes a burst only while the queue has room, with a burst entry
  // that is not in use, one or two entries that stay within the 4 KiB page
  logic [Bursts-1:0] burst_busy_q;

  always_comb begin
    assume (rst_ni == !init_q);
    if (desc_valid_i) begin
      assume (desc_ready && !burst_busy_q[desc_burst_i] && desc_count_i != '0 &&
              32'(desc_count_i) <= Cfg.cpl_merge && 32'(desc_tail_i) + 32'(desc_count_i) <= 256);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_busy_q <= '0;
    end else begin
      if (release_valid) begin
        burst_busy_q[release_burst] <= 1'b0;
      end
      if (desc_valid_i) begin
        burst_busy_q[desc_burst_i] <= 1'b1;
      end
    end
  end

  // Host: AW and W always ready, each B as soon as its AW and last W are in,
  // in AW order
  logic aw_take;
  logic wlast_take;
  logic [7:0] aw_count_q;
  logic [7:0] wlast_count_q;
  logic [7:0] b_count_q;
  logic [Bursts*2-1:0] order_q;
  logic b_valid;
  logic b_cq;

  assign aw_take = axi_wr_req.aw_valid;
  assign wlast_take = axi_wr_req.w_valid && axi_wr_req.w.last;
  assign b_valid = (b_count_q != aw_count_q) && (b_count_q != wlast_count_q);
  assign b_cq = order_q[b_count_q[$clog2(Bursts*2)-1:0]];

  always_comb begin
    axi_wr_rsp = '0;
    axi_wr_rsp.aw_ready = 1'b1;
    axi_wr_rsp.w_ready = 1'b1;
    axi_wr_rsp.b_valid = b_valid;
    axi_wr_rsp.b.id = {1'b1, 6'd0, b_cq};
    axi_wr_rsp.b.resp = AxiRespOkay;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q    <= '0;
      wlast_count_q <= '0;
      b_count_q     <= '0;
    end else begin
      if (aw_take) aw_count_q <= aw_count_q + 1'b1;
      if (wlast_take) wlast_count_q <= wlast_count_q + 1'b1;
      if (b_valid && axi_wr_req.b_ready) b_count_q <= b_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      order_q[aw_count_q[$clog2(Bursts*2)-1:0]] <= axi_wr_req.aw.id[0];
    end
  end

  // Count the cycles since the last burst was pushed
  // The simulation twin in kh_cpl_post also restarts on each B and pauses
  // while the host holds back a B, so its count never exceeds this one here.
  logic [5:0] quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (desc_valid_i) begin
      quiet_q <= '0;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Every pushed burst is written, answered and returned within the bound
      drain_bound : assert (32'(quiet_q) < DrainBound || !busy);
    end
  end

  logic unused;
  assign unused = ^{walk_rd, walk_tag, walk_done, walk_cqid, walk_more, walk_head, halt, halt_cqid,
                    tag_ret, tag_ret_valid, sq_ret, sq_ret_valid, irq_evt, irq_evt_valid,
                    axi_wr_req.w.data, axi_wr_req.w.strb};

endmodule

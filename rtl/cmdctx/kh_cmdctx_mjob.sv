// Media job store

module kh_cmdctx_mjob
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type job_t = kh_pkg::kh_media_job_t
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clr_i,
    input kh_pm_ctl_t pm_ctl_i,

    // Job of a committed I/O command
    input logic wr_i,
    input logic wr_read_i,
    input logic wr_single_i,
    input job_t wr_job_i,

    // Class of the committed command's SQ, and the class weights
    input logic        [1:0] wr_class_i,
    input kh_arb_set_t       arb_set_i,

    // Room in kh_media: Read context, other context, single-request issue
    input logic [2:0] room_i,

    input logic [Cfg.num_tags-1:0] cancel_i,

    // The tag state pipeline still holds a sent or dropped job, or is full
    input logic hold_i,
    input logic full_i,

    // Jobs toward kh_media
    output job_t job_o,
    output logic job_valid_o,
    input  logic job_ready_i,

    // Job taken by kh_media
    output logic            sent_o,
    output logic [TagW-1:0] sent_tag_o,

    // Cancelled job dropped before kh_media saw it
    output logic            drop_o,
    output logic [TagW-1:0] drop_tag_o,

    output logic busy_o
);

  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned JobW = $bits(job_t);
  localparam int unsigned NumKind = 2;
  localparam int unsigned KindRead = 0;
  localparam int unsigned KindOther = 1;
  localparam int unsigned NumClass = 4;
  localparam int unsigned ClassW = 2;
  localparam int unsigned ClassUrgent = 0;
  localparam int unsigned ClassHigh = 1;
  localparam int unsigned ClassLow = 3;

  typedef struct packed {
    logic            single;
    logic [TagW-1:0] tag;
  } entry_t;

  entry_t [NumKind-1:0][NumClass-1:0] head;
  logic   [NumKind-1:0][NumClass-1:0] head_valid;
  logic   [NumKind-1:0][NumClass-1:0] head_cancel;
  logic   [NumKind-1:0][NumClass-1:0] avail;
  logic   [NumKind-1:0][NumClass-1:1] eligible;
  logic                               wr_kind_empty;
  logic                               direct;
  logic   [NumKind-1:0][NumClass-1:0] push;
  logic   [NumKind-1:0][NumClass-1:0] pop;
  logic   [NumKind-1:0][NumClass-1:0] empty;
  logic   [NumKind-1:0]               reload;
  logic   [NumKind-1:0]               weighted_any;
  logic   [NumKind-1:0][  ClassW-1:0] weighted_pick;
  logic   [NumKind-1:0]               send_any;
  logic   [NumKind-1:0][  ClassW-1:0] send_class;
  logic   [NumKind-1:0][  ClassW-1:0] drop_class;
  entry_t [NumKind-1:0]               send_head;
  logic   [NumKind-1:0]               can_send;
  logic   [NumKind-1:0]               can_drop;
  logic   [NumKind-1:0]               cand;
  logic                               prio_q;
  logic                               kind;
  logic                               out_free;
  logic                               issue;
  logic                               drop;
  logic   [   TagW-1:0]               issue_tag;
  logic                               rd_q;
  logic                               valid_q;
  job_t                               job_q;
  logic   [   JobW-1:0]               rdata;
  entry_t                             wr_entry;

  // Send a committed job straight to the offer register
  // A job whose kind has nothing parked and that has room skips its queue and
  // the RAM read, so it reaches kh_media in the cycle after its commit, as it
  // did through a plain queue. It uses no class credit, because nothing waits
  // against it.
  assign wr_kind_empty = wr_read_i ? (&empty[KindRead]) : (&empty[KindOther]);
  assign direct = wr_i && wr_kind_empty && !rd_q && !valid_q && !pm_ctl_i.drain && !clr_i && !full_i &&
      (wr_read_i ? room_i[0] : (room_i[1] && (!wr_single_i || room_i[2])));

  // Queue tags per kind and class in commit order
  assign wr_entry = '{single: wr_single_i, tag: wr_job_i.tag};

  for (genvar k = 0; k < NumKind; k++) begin : g_kind
    for (genvar c = 0; c < NumClass; c++) begin : g_class
      assign push[k][c] = wr_i && !clr_i && !direct && (wr_read_i == (k == KindRead)) &&
          (wr_class_i == ClassW'(c));

      kh_cmdctx_tagq #(
          .T    (entry_t),
          .Depth(NumTags)
      ) u_order (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .clr_i       (clr_i),
          .push_i      (push[k][c]),
          .push_data_i (wr_entry),
          .head_valid_o(head_valid[k][c]),
          .head_o      (head[k][c]),
          .pop_i       (pop[k][c]),
          .empty_o     (empty[k][c])
      );

      assign head_cancel[k][c] = cancel_i[head[k][c].tag];
    end
  end

  assign avail = head_valid & ~head_cancel;

  // Choose a class per kind
  // Urgent goes first, then high, medium and low take turns by credit as in
  // kh_sqarb, one credit per job sent. When no weighted class with a job has
  // credit left, the credits are reloaded from the weights and the kind sends
  // nothing in that cycle. A class whose next head is still being read keeps
  // its credit, because its queue is not empty, so no credit is lost in the
  // two cycles in which a queue refills its head. A cancelled head of any
  // class is dropped first.
  for (genvar k = 0; k < NumKind; k++) begin : g_credit
    kh_wrr_credit #(
        .WeightW(8)
    ) u_credit (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (clr_i),
        .hpw_i      (arb_set_i.hpw),
        .mpw_i      (arb_set_i.mpw),
        .lpw_i      (arb_set_i.lpw),
        .ready_i    (avail[k][NumClass-1:ClassHigh]),
        .pending_i  (~empty[k][NumClass-1:ClassHigh]),
        .reload_en_i(1'b1),
        .urgent_i   (avail[k][ClassUrgent]),
        .take_i     (issue && (kind == 1'(k)) && !avail[k][ClassUrgent]),
        .eligible_o (eligible[k][NumClass-1:ClassHigh]),
        .any_o      (weighted_any[k]),
        .pick_o     (weighted_pick[k]),
        .reload_o   (reload[k])
    );
  end

  always_comb begin
    for (int unsigned k = 0; k < NumKind; k++) begin
      send_any[k]   = avail[k][ClassUrgent] || weighted_any[k];
      send_class[k] = avail[k][ClassUrgent] ? ClassW'(ClassUrgent) : weighted_pick[k];
      send_head[k]  = head[k][send_class[k]];

      can_drop[k]   = |(head_valid[k] & head_cancel[k]);
      drop_class[k] = ClassW'(ClassLow);
      for (int c = NumClass - 1; c >= 0; c--) begin
        if (head_valid[k][c] && head_cancel[k][c]) drop_class[k] = ClassW'(c);
      end
    end
  end

  // Decide what each kind may do
  // A head is sent only while its kind has room, so the offered job is taken
  // within a few cycles.
  assign out_free = !rd_q && !valid_q && !wr_i;
  assign can_send[KindRead] = send_any[KindRead] && room_i[0] && out_free;
  assign can_send[KindOther] = send_any[KindOther] && room_i[1] &&
      (!send_head[KindOther].single || room_i[2]) && out_free;
  assign cand = (can_send | can_drop) & {NumKind{!pm_ctl_i.drain && !clr_i && !hold_i}};

  // Alternate between the kinds
  assign kind = (cand == 2'b11) ? prio_q : cand[KindOther];
  assign issue = cand[kind] && can_send[kind];
  assign drop = cand[kind] && !can_send[kind];
  assign issue_tag = send_head[kind].tag;

  always_comb begin
    pop = '0;
    if (issue) begin
      pop[kind][send_class[kind]] = 1'b1;
    end else if (drop) begin
      pop[kind][drop_class[kind]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= 1'b0;
    end else if (clr_i) begin
      prio_q <= 1'b0;
    end else if (|cand) begin
      prio_q <= !kind;
    end
  end

  // Job RAM by tag; the commit write has the port
  kh_sram_sp #(
      .Width(JobW),
      .Depth(NumTags)
  ) u_job_ram (
      .clk_i  (clk_i),
      .en_i   (wr_i || issue),
      .we_i   (wr_i),
      .addr_i (wr_i ? wr_job_i.tag : issue_tag),
      .wdata_i(wr_job_i),
      .rdata_o(rdata)
  );

  // Hold the read job until kh_media takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q    <= 1'b0;
      valid_q <= 1'b0;
    end else if (clr_i) begin
      rd_q    <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      rd_q <= issue;
      if (rd_q || direct) begin
        valid_q <= 1'b1;
      end else if (job_ready_i) begin
        valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_q) begin
      job_q <= job_t'(rdata);
    end else if (direct) begin
      job_q <= wr_job_i;
    end
  end

  assign job_o = job_q;
  assign job_valid_o = valid_q;
  assign sent_o = valid_q && job_ready_i;
  assign sent_tag_o = job_q.tag;
  assign drop_o = drop;
  assign drop_tag_o = head[kind][drop_class[kind]].tag;

  // Parked and offered jobs wait for the clear in a drain
  assign busy_o = rd_q || (!pm_ctl_i.drain && (valid_q || !(&empty)));

  logic unused_fields;
  assign unused_fields = ^{pm_ctl_i.stop_fetch, pm_ctl_i.flr, pm_ctl_i.quiesced, arb_set_i.wrr,
                           reload};

`ifndef SYNTHESIS
  // One job between the pick and kh_media
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_q && valid_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> !rd_q && !valid_q && !wr_i);

  // A sent job had room for its kind
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> ((kind == 1'(KindRead)) ? room_i[0] : room_i[1]));

  // Only cancelled heads are dropped, and only a live head is sent
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop |-> head_cancel[kind][drop_class[kind]]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> avail[kind][send_class[kind]]);

  // Urgent ahead of the weighted classes, and never a class without credit
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue && avail[kind][ClassUrgent] |-> send_class[kind] == ClassW'(ClassUrgent));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue && send_class[kind] != ClassW'(ClassUrgent) |->
    eligible[kind][send_class[kind]] && !reload[kind]);

  // Nothing is sent or dropped while the last one waits for the tag state pipeline
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !issue && !drop);
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_i |-> !direct);

  // At most one pop per cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop));

  // The RAM read returns the tag that was sent
  logic [TagW-1:0] issued_tag_q;
  always_ff @(posedge clk_i) if (issue) issued_tag_q <= issue_tag;
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    rd_q |=> job_valid_o && job_o.tag == $past(
      issued_tag_q
  ));

  // Output held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ));

  // Each tag is parked at most once, and never past the commit of its next command
  logic [NumTags-1:0] parked_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= '0;
    end else if (clr_i) begin
      parked_q <= '0;
    end else begin
      for (int k = 0; k < NumKind; k++) begin
        for (int c = 0; c < NumClass; c++) begin
          if (pop[k][c]) parked_q[head[k][c].tag] <= 1'b0;
        end
      end
      if (wr_i && !direct) parked_q[wr_job_i.tag] <= 1'b1;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_i |-> !parked_q[wr_job_i.tag]);
  for (genvar k = 0; k < NumKind; k++) begin : g_pop_kind
    for (genvar c = 0; c < NumClass; c++) begin : g_pop_class
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        pop[k][c] |-> parked_q[head[k][c].tag]);
    end
  end

  // A job sent straight finds the offer register free and its kind with room
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    direct |-> !valid_q && !rd_q && (wr_read_i ? room_i[0] : room_i[1]));

  // Nothing leaves in a drain
  assert property (@(posedge clk_i) disable iff (!rst_ni) pm_ctl_i.drain |-> !issue && !drop);
`endif

endmodule

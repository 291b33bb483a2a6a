// SQ arbiter classes

module kh_sqarb_arb
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    localparam int unsigned NumQ = Cfg.num_queues,
    localparam int unsigned IdxW = $clog2(NumQ)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Registered requests and per-SQ class
    input logic [NumQ-1:0]      req_i,
    input logic [NumQ-1:0][1:0] prio_i,

    // Settings
    input logic       wrr_i,
    input logic [7:0] hpw_i,
    input logic [7:0] mpw_i,
    input logic [7:0] lpw_i,

    // Grant permission for admin and I/O
    input logic admin_en_i,
    input logic io_en_i,

    output logic            gnt_valid_o,
    output logic [QidW-1:0] gnt_qid_o
);

  localparam int unsigned NumClass = 4;

  typedef enum logic [1:0] {
    ClassUrgent = 2'd0,
    ClassHigh   = 2'd1,
    ClassMedium = 2'd2,
    ClassLow    = 2'd3
  } class_e;

  logic [NumClass-1:0][NumQ-1:0] class_req;
  logic [NumClass-1:0][NumQ-1:0] unused_gnt;
  logic [NumClass-1:0][IdxW-1:0] class_idx;
  logic [NumClass-1:0] class_any;
  logic [NumClass-1:0] class_adv;
  logic [NumClass-1:1] eligible;
  logic weighted_any;
  logic [1:0] weighted_pick;
  logic admin_gnt;
  logic io_gnt;
  logic reload;
  class_e pick;

  // Split I/O requests by class
  // In round-robin mode every I/O SQ sits in the urgent ring, which is then
  // simply the one strict ring after admin.
  always_comb begin
    class_req = '0;
    for (int unsigned q = 1; q < NumQ; q++) begin
      for (int unsigned c = 0; c < NumClass; c++) begin
        class_req[c][q] = req_i[q] && (wrr_i ? (prio_i[q] == 2'(c)) : (c == 0));
      end
    end
  end

  for (genvar c = 0; c < NumClass; c++) begin : g_class
    kh_rr_arb #(
        .N(NumQ)
    ) u_rr (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (class_req[c]),
        .gnt_o    (unused_gnt[c]),
        .gnt_idx_o(class_idx[c]),
        .advance_i(class_adv[c])
    );
    assign class_any[c] = |class_req[c];
  end

  // Pick a class
  // Admin is strictly first, then urgent. High, medium and low take turns by
  // credit, one credit per grant. When no class with requests has credit
  // left, every credit is reloaded from its weight and the cycle grants nothing.
  assign admin_gnt = req_i[0] && admin_en_i;

  kh_wrr_credit #(
      .WeightW(8)
  ) u_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .hpw_i      (hpw_i),
      .mpw_i      (mpw_i),
      .lpw_i      (lpw_i),
      .ready_i    (class_any[NumClass-1:1]),
      .pending_i  (class_any[NumClass-1:1]),
      .reload_en_i(io_en_i && !admin_gnt),
      .urgent_i   (class_any[ClassUrgent]),
      .take_i     (io_gnt && !class_any[ClassUrgent]),
      .eligible_o (eligible),
      .any_o      (weighted_any),
      .pick_o     (weighted_pick),
      .reload_o   (reload)
  );

  assign pick   = class_any[ClassUrgent] ? ClassUrgent : class_e'(weighted_pick);

  assign io_gnt = io_en_i && !admin_gnt && (class_any[ClassUrgent] || weighted_any);

  // Advance the winning ring
  always_comb begin
    class_adv = '0;
    class_adv[pick] = io_gnt;
  end

  // Grant
  assign gnt_valid_o = admin_gnt || io_gnt;
  assign gnt_qid_o   = admin_gnt ? '0 : QidW'(class_idx[pick]);

`ifndef SYNTHESIS
  // Grant only requested SQs
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid_o |-> req_i[gnt_qid_o]);

  // Admin first
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i[0] && admin_en_i |-> gnt_valid_o && gnt_qid_o == '0);

  // Never grant a class without credit, and never in a reload cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    io_gnt && pick != ClassUrgent |-> eligible[pick] && !reload);

  // Urgent ahead of weighted classes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    io_gnt && class_any[ClassUrgent] |-> pick == ClassUrgent);
`endif

endmodule

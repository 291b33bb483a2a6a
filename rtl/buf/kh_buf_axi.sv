// Buffer back-end AXI4 slave

module kh_buf_axi
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type bs_req_t = kh_pkg::bs_req_t,
    parameter type bs_rsp_t = kh_pkg::bs_rsp_t,
    parameter int unsigned SideW = 16,
    localparam int unsigned BeatIdxW = $clog2(kh_pkg::BeatsPerSlot)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    input  bs_req_t bs_req_i,
    output bs_rsp_t bs_rsp_o,

    // Slots open to the back end
    input logic [Cfg.slots-1:0] be_write_ok_i,
    input logic [Cfg.slots-1:0] be_read_ok_i,

    // Crossbar write port
    output logic                wr_valid_o,
    input  logic                wr_ready_i,
    output logic                wr_null_o,
    output logic                wr_meta_o,
    output logic [   SlotW-1:0] wr_slot_o,
    output logic [BeatIdxW-1:0] wr_beat_o,
    output logic [   BeatW-1:0] wr_data_o,
    output logic                wr_evt_o,
    output logic [   SideW-1:0] wr_side_o,
    input  logic                wr_gnt_evt_i,
    input  logic [   SideW-1:0] wr_gnt_side_i,

    // Crossbar read port
    output logic                rd_valid_o,
    input  logic                rd_ready_i,
    output logic                rd_null_o,
    output logic                rd_meta_o,
    output logic [   SlotW-1:0] rd_slot_o,
    output logic [BeatIdxW-1:0] rd_beat_o,
    output logic                rd_evt_o,
    output logic [   SideW-1:0] rd_side_o,
    input  logic                ret_valid_i,
    output logic                ret_ready_o,
    input  logic [   BeatW-1:0] ret_data_i,
    input  logic [   SideW-1:0] ret_side_i,

    // Firmware beats at low priority
    input  logic                fw_wr_valid_i,
    output logic                fw_wr_ready_o,
    input  logic                fw_meta_i,
    input  logic [   SlotW-1:0] fw_slot_i,
    input  logic [BeatIdxW-1:0] fw_beat_i,
    input  logic [   BeatW-1:0] fw_data_i,
    output logic                fw_wr_done_o,
    input  logic                fw_rd_valid_i,
    output logic                fw_rd_ready_o,
    output logic                fw_rd_done_o,
    output logic [   BeatW-1:0] fw_rd_data_o,

    output logic slverr_o,
    output logic busy_o
);

  localparam int unsigned SlotIdxW = $clog2(Cfg.slots);
  localparam int unsigned BDepth = 4;
  localparam int unsigned BCntW = $clog2(BDepth + 1);
  localparam logic [2:0] BeatSize = 3'd5;

  typedef struct packed {
    logic [SideW-10:0] rsvd;
    logic              fw;
    logic [BsIdW-1:0]  id;
    logic              last;
    logic              err;
  } side_t;

  // Burst decode
  typedef struct packed {
    logic [BsIdW-1:0] id;
    logic [7:0]       len;
    logic             meta;
    logic             bad;
    logic [SlotW-1:0] slot;
    logic             meta_half;
    logic [6:0]       beat;
  } burst_t;

  function automatic burst_t decode(bs_ax_t ax);
    burst_t b;
    logic [8:0] end_beat;
    logic crosses;
    b.id = ax.id;
    b.len = ax.len;
    b.meta = ax.addr[19];
    b.slot = ax.addr[18:12];
    b.meta_half = ax.addr[12];
    b.beat = ax.addr[11:5];
    end_beat = {2'b00, ax.addr[11:5]} + {1'b0, ax.len};
    crosses = (end_beat > 9'd127);
    b.bad = (ax.burst != AxiBurstIncr) || (ax.size != BeatSize) || (ax.addr[4:0] != '0) || crosses;
    if (ax.addr[19]) begin
      b.bad = b.bad || !Cfg.pi_en || (ax.addr[18:13] != '0);
    end
    return b;
  endfunction

  // W beat as kept in the skid buffer
  typedef struct packed {
    logic [BeatW-1:0] data;
    logic             full;
    logic             last;
  } w_beat_t;

  // Map a beat of a burst to its bank and row
  logic [6:0] w_off;
  logic [6:0] r_off;

  // --------------------------------------------------------------------------
  // Write bursts
  // --------------------------------------------------------------------------

  burst_t aw_in;
  burst_t aw_head;
  logic aw_valid;
  logic aw_pop;
  logic [7:0] w_beat_q;
  logic w_err_q;
  logic w_last;
  logic w_good;
  logic w_want;
  logic w_push;
  logic [SlotW-1:0] w_slot;
  logic [BCntW-1:0] b_out_q;
  logic b_credit;
  logic [BsIdW-1:0] b_id;
  logic b_err;
  logic w_use_fw;
  logic w_use_good;
  w_beat_t w_in;
  w_beat_t w_head;
  logic w_valid;

  assign aw_in = decode(bs_req_i.aw);

  kh_fifo #(
      .T    (burst_t),
      .Depth(2)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (bs_req_i.aw_valid),
      .in_ready_o (bs_rsp_o.aw_ready),
      .in_data_i  (aw_in),
      .out_valid_o(aw_valid),
      .out_ready_i(aw_pop),
      .out_data_o (aw_head),
      .count_o    ()
  );

  // Take W through a skid buffer, so that WREADY comes from a flop and not
  // from WVALID, which an AXI subordinate must not pass through
  assign w_in.data = bs_req_i.w.data;
  assign w_in.full = &bs_req_i.w.strb;
  assign w_in.last = bs_req_i.w.last;

  kh_skid #(
      .T(w_beat_t)
  ) u_w_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (bs_req_i.w_valid),
      .in_ready_o (bs_rsp_o.w_ready),
      .in_data_i  (w_in),
      .out_valid_o(w_valid),
      .out_ready_i(w_push),
      .out_data_o (w_head)
  );

  assign w_off = aw_head.beat + w_beat_q[6:0];
  assign w_slot = aw_head.meta ? {aw_head.meta_half, w_off[6:1]} : aw_head.slot;
  assign w_last = (w_beat_q == aw_head.len);
  assign w_good = !aw_head.bad && (32'(w_slot) < Cfg.slots) && be_write_ok_i[w_slot[SlotIdxW-1:0]] &&
      w_head.full;
  assign b_credit = (b_out_q != BCntW'(BDepth));
  assign w_want = aw_valid && w_valid && (b_credit || !w_last);
  assign w_push = w_want && !w_use_fw && wr_ready_i;
  assign aw_pop = w_push && w_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
      w_err_q  <= 1'b0;
    end else if (clr_i) begin
      w_beat_q <= '0;
      w_err_q  <= 1'b0;
    end else if (w_push) begin
      w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
      w_err_q  <= w_last ? 1'b0 : (w_err_q || !w_use_good);
    end
  end

  // Share the port with firmware. The back end goes first, but a firmware beat
  // that has waited a cycle goes next, so at most one W beat enters ahead of
  // it. A request that waits keeps its source and its check result, because
  // the queue input must not change until it is taken.
  side_t w_side;
  logic  w_hold_q;
  logic  w_hold_fw_q;
  logic  w_hold_good_q;
  logic  w_fw_wait_q;
  logic  w_fw_first;

  assign w_fw_first = w_fw_wait_q && fw_wr_valid_i;
  assign w_use_fw   = w_hold_q ? w_hold_fw_q : (!w_want || w_fw_first);
  assign w_use_good = w_hold_q ? w_hold_good_q : w_good;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_hold_q <= 1'b0;
      w_hold_fw_q <= 1'b0;
      w_hold_good_q <= 1'b0;
      w_fw_wait_q <= 1'b0;
    end else if (clr_i) begin
      w_hold_q <= 1'b0;
      w_hold_fw_q <= 1'b0;
      w_hold_good_q <= 1'b0;
      w_fw_wait_q <= 1'b0;
    end else begin
      w_hold_q <= wr_valid_o && !wr_ready_i;
      w_hold_fw_q <= w_use_fw;
      w_hold_good_q <= w_use_good;
      w_fw_wait_q <= fw_wr_valid_i && !fw_wr_ready_o;
    end
  end

  always_comb begin
    w_side = '0;
    w_side.id = w_use_fw ? '0 : aw_head.id;
    w_side.err = w_err_q || !w_use_good;
    w_side.fw = w_use_fw;
  end

  assign wr_valid_o = w_want || fw_wr_valid_i;
  assign wr_null_o = !w_use_fw && !w_use_good;
  assign wr_meta_o = w_use_fw ? fw_meta_i : aw_head.meta;
  assign wr_slot_o = w_use_fw ? fw_slot_i : w_slot;
  assign wr_beat_o = w_use_fw ? fw_beat_i : (aw_head.meta ? BeatIdxW'(w_off[0]) : w_off);
  assign wr_data_o = w_use_fw ? fw_data_i : w_head.data;
  assign wr_evt_o = w_use_fw || w_last;
  assign wr_side_o = w_side;
  assign fw_wr_ready_o = w_use_fw && wr_ready_i;

  // Answer B once the last beat is granted at its bank
  side_t wr_gnt_side;
  logic  b_push;
  logic  b_pop;
  logic  b_in_ready;

  assign wr_gnt_side = side_t'(wr_gnt_side_i);
  assign b_push = wr_gnt_evt_i && !wr_gnt_side.fw;
  assign fw_wr_done_o = wr_gnt_evt_i && wr_gnt_side.fw;
  assign b_pop = bs_rsp_o.b_valid && bs_req_i.b_ready;

  kh_fifo #(
      .T    (logic [BsIdW:0]),
      .Depth(BDepth)
  ) u_b_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (b_push),
      .in_ready_o (b_in_ready),
      .in_data_i  ({wr_gnt_side.id, wr_gnt_side.err}),
      .out_valid_o(bs_rsp_o.b_valid),
      .out_ready_i(bs_req_i.b_ready),
      .out_data_o ({b_id, b_err}),
      .count_o    ()
  );

  assign bs_rsp_o.b.id   = b_id;
  assign bs_rsp_o.b.resp = b_err ? AxiRespSlvErr : AxiRespOkay;

  // Reserve B space when the last beat goes in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_out_q <= '0;
    end else if (clr_i) begin
      b_out_q <= '0;
    end else if (aw_pop != b_pop) begin
      b_out_q <= aw_pop ? b_out_q + 1'b1 : b_out_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Read bursts
  // --------------------------------------------------------------------------

  burst_t ar_in;
  burst_t ar_head;
  logic ar_valid;
  logic ar_pop;
  logic [7:0] r_beat_q;
  logic r_last;
  logic r_good;
  logic r_push;
  logic [SlotW-1:0] r_slot;
  side_t r_side;
  logic r_use_fw;
  logic r_use_good;

  assign ar_in = decode(bs_req_i.ar);

  kh_fifo #(
      .T    (burst_t),
      .Depth(2)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (bs_req_i.ar_valid),
      .in_ready_o (bs_rsp_o.ar_ready),
      .in_data_i  (ar_in),
      .out_valid_o(ar_valid),
      .out_ready_i(ar_pop),
      .out_data_o (ar_head),
      .count_o    ()
  );

  assign r_off  = ar_head.beat + r_beat_q[6:0];
  assign r_slot = ar_head.meta ? {ar_head.meta_half, r_off[6:1]} : ar_head.slot;
  assign r_last = (r_beat_q == ar_head.len);
  assign r_good = !ar_head.bad && (32'(r_slot) < Cfg.slots) && be_read_ok_i[r_slot[SlotIdxW-1:0]];
  assign r_push = ar_valid && !r_use_fw && rd_ready_i;
  assign ar_pop = r_push && r_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_beat_q <= '0;
    end else if (clr_i) begin
      r_beat_q <= '0;
    end else if (r_push) begin
      r_beat_q <= r_last ? '0 : r_beat_q + 1'b1;
    end
  end

  // Share the port and hold a waiting request as on the write side
  logic r_hold_q;
  logic r_hold_fw_q;
  logic r_hold_good_q;
  logic r_fw_wait_q;
  logic r_fw_first;

  assign r_fw_first = r_fw_wait_q && fw_rd_valid_i;
  assign r_use_fw   = r_hold_q ? r_hold_fw_q : (!ar_valid || r_fw_first);
  assign r_use_good = r_hold_q ? r_hold_good_q : r_good;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_hold_q <= 1'b0;
      r_hold_fw_q <= 1'b0;
      r_hold_good_q <= 1'b0;
      r_fw_wait_q <= 1'b0;
    end else if (clr_i) begin
      r_hold_q <= 1'b0;
      r_hold_fw_q <= 1'b0;
      r_hold_good_q <= 1'b0;
      r_fw_wait_q <= 1'b0;
    end else begin
      r_hold_q <= rd_valid_o && !rd_ready_i;
      r_hold_fw_q <= r_use_fw;
      r_hold_good_q <= r_use_good;
      r_fw_wait_q <= fw_rd_valid_i && !fw_rd_ready_o;
    end
  end

  always_comb begin
    r_side = '0;
    r_side.fw = r_use_fw;
    r_side.id = r_use_fw ? '0 : ar_head.id;
    r_side.last = r_last && !r_use_fw;
    r_side.err = !r_use_good;
  end

  assign rd_valid_o = ar_valid || fw_rd_valid_i;
  assign rd_null_o = !r_use_fw && !r_use_good;
  assign rd_meta_o = r_use_fw ? fw_meta_i : ar_head.meta;
  assign rd_slot_o = r_use_fw ? fw_slot_i : r_slot;
  assign rd_beat_o = r_use_fw ? fw_beat_i : (ar_head.meta ? BeatIdxW'(r_off[0]) : r_off);
  assign rd_evt_o = 1'b0;
  assign rd_side_o = r_side;
  assign fw_rd_ready_o = r_use_fw && rd_ready_i;

  // Route returns to R or to the staging register
  side_t ret_side;

  assign ret_side = side_t'(ret_side_i);
  assign bs_rsp_o.r_valid = ret_valid_i && !ret_side.fw;
  assign bs_rsp_o.r.id = ret_side.id;
  assign bs_rsp_o.r.data = ret_data_i;
  assign bs_rsp_o.r.resp = ret_side.err ? AxiRespSlvErr : AxiRespOkay;
  assign bs_rsp_o.r.last = ret_side.last;
  assign ret_ready_o = ret_side.fw || bs_req_i.r_ready;
  assign fw_rd_done_o = ret_valid_i && ret_side.fw;
  assign fw_rd_data_o = ret_data_i;

  logic unused_side;
  assign unused_side = ^{wr_gnt_side.rsvd, wr_gnt_side.last, ret_side.rsvd};

  assign slverr_o = (b_pop && b_err) ||
      (bs_rsp_o.r_valid && bs_req_i.r_ready && ret_side.err && ret_side.last);

  assign busy_o = aw_valid || w_valid || ar_valid || bs_rsp_o.b_valid || (b_out_q != '0) || ret_valid_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // B space was reserved
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) b_push |-> b_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_out_q <= BCntW'(BDepth));

  // AXI handshakes toward the back end
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    bs_rsp_o.b_valid && !bs_req_i.b_ready |=> bs_rsp_o.b_valid && $stable(
      bs_rsp_o.b
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    bs_rsp_o.r_valid && !bs_req_i.r_ready |=> bs_rsp_o.r_valid && $stable(
      bs_rsp_o.r
  ));

  // WLAST matches the burst length
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_push |-> w_head.last == w_last)
  else $error("back-end WLAST does not match AWLEN");

  // W enters the skid buffer only while it has room, and a beat waiting in it
  // to enter a burst stays put until it is taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    bs_rsp_o.w_ready |-> !u_w_skid.skid_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    w_valid && !w_push |=> w_valid && $stable(
      w_head
  ));

  // Count the back-end beats that enter a port while a firmware beat waits
  logic [1:0] fw_wr_passed_q;
  logic [1:0] fw_rd_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_wr_passed_q <= '0;
      fw_rd_passed_q <= '0;
    end else begin
      if (clr_i || !fw_wr_valid_i || fw_wr_ready_o) begin
        fw_wr_passed_q <= '0;
      end else if (w_push && (fw_wr_passed_q != 2'd3)) begin
        fw_wr_passed_q <= fw_wr_passed_q + 1'b1;
      end
      if (clr_i || !fw_rd_valid_i || fw_rd_ready_o) begin
        fw_rd_passed_q <= '0;
      end else if (r_push && (fw_rd_passed_q != 2'd3)) begin
        fw_rd_passed_q <= fw_rd_passed_q + 1'b1;
      end
    end
  end

  // A firmware beat lets at most one back-end beat in ahead of it
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    fw_wr_valid_i && w_push |-> fw_wr_passed_q == '0)
  else $error("firmware beat write passed over by a second back-end W beat");
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    fw_rd_valid_i && r_push |-> fw_rd_passed_q == '0)
  else $error("firmware beat read passed over by a second back-end read");

  // A waiting firmware beat is never pushed without its valid
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    wr_valid_o && w_use_fw |-> fw_wr_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    rd_valid_o && r_use_fw |-> fw_rd_valid_i);
`endif

endmodule

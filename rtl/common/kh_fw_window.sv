// Firmware window answer and event queue

module kh_fw_window #(
    parameter type evt_t = logic [7:0],
    parameter type rb_req_t = kh_pkg::kh_rb_req_t,
    parameter type rb_rsp_t = kh_pkg::kh_rb_rsp_t,
    parameter int unsigned EvtDepth = 4,
    parameter logic [11:0] StatusAddr = 12'h000,
    parameter logic [11:0] PopAddr = 12'h008,
    localparam int unsigned CountWidth = $clog2(EvtDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Window request, decoded by the unit
    input  rb_req_t        rb_req_i,
    output logic           rb_take_o,
    input  logic    [31:0] rb_rdata_i,
    input  logic           rb_err_i,
    output rb_rsp_t        rb_rsp_o,
    output logic           rb_busy_o,

    // Events
    input  logic                  evt_valid_i,
    input  evt_t                  evt_i,
    output logic                  evt_valid_o,
    output evt_t                  evt_o,
    output logic [CountWidth-1:0] evt_count_o,
    output logic                  overflow_o,
    output logic                  irq_o
);

  logic alive_q;
  logic rb_rvalid_q;
  logic [31:0] rb_rdata_q;
  logic rb_err_q;
  logic evt_in_ready;
  logic evt_pop;
  logic overflow_clear;
  logic overflow_q;

  // Track reset release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Take one request per cycle outside reset and clear
  assign rb_take_o = rb_req_i.valid && alive_q && !clr_i;
  assign evt_pop = rb_take_o && rb_req_i.write && rb_req_i.addr == PopAddr;
  assign overflow_clear = rb_take_o && rb_req_i.write && rb_req_i.addr == StatusAddr &&
      rb_req_i.wdata[1];

  // Queue events
  // An event that finds the queue full is lost and only sets the overflow bit,
  // so it is offered to the queue only when the queue can take it.
  kh_fifo #(
      .T    (evt_t),
      .Depth(EvtDepth)
  ) u_evt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (evt_valid_i && evt_in_ready),
      .in_ready_o (evt_in_ready),
      .in_data_i  (evt_i),
      .out_valid_o(evt_valid_o),
      .out_ready_i(evt_pop),
      .out_data_o (evt_o),
      .count_o    (evt_count_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else if (clr_i) begin
      overflow_q <= 1'b0;
    end else if (evt_valid_i && !evt_in_ready) begin
      overflow_q <= 1'b1;
    end else if (overflow_clear) begin
      overflow_q <= 1'b0;
    end
  end

  assign overflow_o = overflow_q;
  assign irq_o = evt_valid_o || overflow_q;

  // Answer one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_rvalid_q <= 1'b0;
    end else begin
      rb_rvalid_q <= rb_take_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rb_take_o) begin
      rb_rdata_q <= rb_rdata_i;
      rb_err_q   <= rb_err_i;
    end
  end

  always_comb begin
    rb_rsp_o        = '0;
    rb_rsp_o.ready  = alive_q && !clr_i;
    rb_rsp_o.rvalid = rb_rvalid_q;
    rb_rsp_o.rdata  = rb_rdata_q;
    rb_rsp_o.err    = rb_err_q;
  end

  assign rb_busy_o = rb_rvalid_q;

  // Strobes matter only to the unit's own registers
  logic unused_strobes;
  assign unused_strobes = ^rb_req_i.wstrb;

`ifndef SYNTHESIS
  // Every accepted request gets exactly one answer in the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) rb_take_o |=> rb_rsp_o.rvalid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rb_take_o |=> !rb_rsp_o.rvalid);

  // Nothing is taken in reset or clear
  assert property (@(posedge clk_i) disable iff (!rst_ni) clr_i |-> !rb_take_o && !rb_rsp_o.ready);

  // A lost event always leaves the overflow bit set
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_valid_i && !evt_in_ready && !clr_i |=> overflow_q);
`endif

endmodule

// Firmware APB slave and window 0

module kh_regs_fw
  import kh_pkg::*;
#(
    parameter type apb_req_t = kh_pkg::apb_req_t,
    parameter type apb_rsp_t = kh_pkg::apb_rsp_t,
    parameter type rb_req_t = kh_pkg::kh_rb_req_t,
    parameter type rb_rsp_t = kh_pkg::kh_rb_rsp_t,
    parameter type qcfg_t = kh_pkg::kh_qcfg_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    input  apb_req_t       apb_req_i,
    output apb_rsp_t       apb_rsp_o,
    output logic           fw_irq_o,
    output rb_req_t  [7:1] win_req_o,
    input  rb_rsp_t  [7:1] win_rsp_i,
    input  logic     [7:1] win_irq_i,

    // Controller
    output logic         ack_accept_o,
    output logic         ack_refuse_o,
    output logic         shn_done_o,
    output logic         qop_valid_o,
    output logic  [ 2:0] qop_cmd_o,
    output qcfg_t        qop_cfg_o,
    input  logic         qop_busy_i,
    input  logic         qop_err_i,
    input  logic  [ 2:0] qop_reason_i,
    input  logic         en_evt_i,
    input  logic         shn_evt_i,
    input  logic  [31:0] cc_i,
    input  logic  [ 3:0] csts_i,
    input  logic  [ 2:0] ctrl_state_i,
    input  logic  [ 3:0] check_i,

    // Doorbell events
    input logic             evt_valid_i,
    input logic [ QidW-1:0] evt_qid_i,
    input logic [      1:0] evt_sq_kind_i,
    input logic [      1:0] evt_cq_kind_i,
    input logic [QptrW-1:0] evt_sq_value_i,
    input logic [QptrW-1:0] evt_cq_value_i,

    // Pointer readback
    output logic [ QidW-1:0] fw_qid_o,
    input  logic [QptrW-1:0] fw_sq_tail_i,
    input  logic [QptrW-1:0] fw_sq_head_i,
    input  logic [QptrW-1:0] fw_cq_head_i,
    input  logic [QptrW-1:0] fw_cq_tail_i,
    input  logic [QptrW-1:0] fw_sq_size_i,
    input  logic [QptrW-1:0] fw_cq_size_i,
    input  logic             fw_sq_en_i,
    input  logic             fw_cq_en_i
);

  // Window 0 offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegIrqStatus = 12'h004;
  localparam logic [11:0] RegIrqEnable = 12'h008;
  localparam logic [11:0] RegCtrlAck = 12'h00c;
  localparam logic [11:0] RegCtrlStatus = 12'h010;
  localparam logic [11:0] RegCc = 12'h014;
  localparam logic [11:0] RegQopQid = 12'h020;
  localparam logic [11:0] RegQopBaseLo = 12'h024;
  localparam logic [11:0] RegQopBaseHi = 12'h028;
  localparam logic [11:0] RegQopSize = 12'h02c;
  localparam logic [11:0] RegQopAttr = 12'h030;
  localparam logic [11:0] RegQopCmd = 12'h034;
  localparam logic [11:0] RegQopStatus = 12'h038;
  localparam logic [11:0] RegDbEvt = 12'h040;
  localparam logic [11:0] RegDbEvtValue = 12'h044;
  localparam logic [11:0] RegDbEvtPop = 12'h048;
  localparam logic [11:0] RegDbEvtCount = 12'h04c;
  localparam logic [11:0] RegPtrQid = 12'h050;
  localparam logic [11:0] RegPtrSq = 12'h054;
  localparam logic [11:0] RegPtrCq = 12'h058;
  localparam logic [11:0] RegPtrSize = 12'h05c;
  localparam logic [11:0] RegPtrEn = 12'h060;

  // "KH" and version 1.0
  localparam logic [31:0] IdValue = 32'h4b48_0100;

  // Status bits
  localparam int unsigned IrqEnEvt = 0;
  localparam int unsigned IrqShnEvt = 1;
  localparam int unsigned IrqDbEvt = 2;
  localparam int unsigned IrqDbOvf = 3;
  localparam int unsigned IrqWinBase = 8;
  localparam logic [15:0] IrqEnableMask = 16'hfe0f;

  localparam int unsigned EvtDepth = 8;
  localparam int unsigned EvtCountW = $clog2(EvtDepth + 1);

  typedef struct packed {
    logic [QidW-1:0]  qid;
    logic [1:0]       sq_kind;
    logic [1:0]       cq_kind;
    logic [QptrW-1:0] sq_value;
    logic [QptrW-1:0] cq_value;
  } db_evt_t;

  typedef enum logic [1:0] {
    ApbIdle,
    ApbFwd,
    ApbWait
  } apb_state_e;

  apb_state_e state_q;
  logic done_q;
  logic [31:0] rdata_q;
  logic err_q;
  logic [2:0] win_q;
  logic write_q;
  logic [11:0] addr_q;
  logic [31:0] wdata_q;
  logic [3:0] wstrb_q;
  logic irq_q;

  logic start;
  logic [3:0] win;
  logic [11:0] offset;
  logic local_wr;
  logic local_hit;
  logic [31:0] local_rdata;
  rb_rsp_t sel_rsp;
  logic fwd_take;
  logic fwd_answer;
  logic fwd_abort;

  // Window 0 state
  logic [15:0] irq_status;
  logic [15:0] irq_enable_q;
  logic en_evt_q;
  logic shn_evt_q;
  logic ovf_q;
  logic [QidW-1:0] qop_qid_q;
  logic [31:12] qop_base_lo_q;
  logic [31:0] qop_base_hi_q;
  logic [QptrW-1:0] qop_size_q;
  logic [18:0] qop_attr_q;
  logic [QidW-1:0] ptr_qid_q;

  // Doorbell event queue
  db_evt_t evt_in;
  db_evt_t evt_head;
  logic evt_push;
  logic evt_ready;
  logic evt_head_valid;
  logic evt_pop;
  logic [EvtCountW-1:0] evt_count;

  // Merge strobed bytes
  function automatic logic [31:0] merge32(input logic [31:0] old_value, input logic [31:0] data,
                                          input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // APB transfer
  // --------------------------------------------------------------------------

  // Start in the first access cycle and complete from registers
  // Protection bits are not checked
  logic unused_pprot;
  assign unused_pprot = ^apb_req_i.pprot;

  assign win = apb_req_i.paddr[15:12];
  assign offset = apb_req_i.paddr[11:0];
  assign start = apb_req_i.psel & apb_req_i.penable & ~done_q & (state_q == ApbIdle) & ~clr_i;
  assign local_wr = start & apb_req_i.pwrite & (win == ApbWinRegs);

  // Answer of the selected window
  assign sel_rsp = win_rsp_i[win_q];
  assign fwd_take = (state_q == ApbFwd) & sel_rsp.ready;
  assign fwd_answer = ((state_q == ApbWait) | fwd_take) & sel_rsp.rvalid;

  // Give up on an answer that a cleared unit will not send
  // kh_pm is never cleared, so its window keeps waiting.
  assign fwd_abort = (state_q == ApbWait) & clr_i & ~sel_rsp.rvalid & (win_q != 3'(ApbWinPm));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ApbIdle;
      done_q  <= 1'b0;
      rdata_q <= '0;
      err_q   <= 1'b0;
      win_q   <= 3'd1;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        ApbIdle: begin
          if (start) begin
            if (win == ApbWinRegs) begin
              done_q  <= 1'b1;
              rdata_q <= apb_req_i.pwrite ? '0 : local_rdata;
              err_q   <= ~local_hit;
            end else if (win[3]) begin
              done_q  <= 1'b1;
              rdata_q <= '0;
              err_q   <= 1'b1;
            end else begin
              state_q <= ApbFwd;
              win_q   <= win[2:0];
            end
          end
        end
        ApbFwd, ApbWait: begin
          if (fwd_answer || fwd_abort) begin
            state_q <= ApbIdle;
            done_q  <= 1'b1;
            rdata_q <= fwd_answer ? sel_rsp.rdata : '0;
            err_q   <= fwd_answer ? sel_rsp.err : 1'b1;
          end else if (fwd_take) begin
            state_q <= ApbWait;
          end
        end
        default: state_q <= ApbIdle;
      endcase
    end
  end

  // Hold the forwarded request
  always_ff @(posedge clk_i) begin
    if (start) begin
      write_q <= apb_req_i.pwrite;
      addr_q  <= offset;
      wdata_q <= apb_req_i.pwdata;
      wstrb_q <= apb_req_i.pwrite ? apb_req_i.pstrb : 4'h0;
    end
  end

  for (genvar w = 1; w < 8; w++) begin : g_win_req
    assign win_req_o[w].valid = (state_q == ApbFwd) & (win_q == 3'(w));
    assign win_req_o[w].write = write_q;
    assign win_req_o[w].addr  = addr_q;
    assign win_req_o[w].wdata = wdata_q;
    assign win_req_o[w].wstrb = wstrb_q;
  end

  assign apb_rsp_o.pready  = done_q;
  assign apb_rsp_o.prdata  = rdata_q;
  assign apb_rsp_o.pslverr = err_q;

  // --------------------------------------------------------------------------
  // Window 0 registers
  // --------------------------------------------------------------------------

  always_comb begin
    irq_status = '0;
    irq_status[IrqEnEvt] = en_evt_q;
    irq_status[IrqShnEvt] = shn_evt_q;
    irq_status[IrqDbEvt] = evt_head_valid;
    irq_status[IrqDbOvf] = ovf_q;
    irq_status[IrqWinBase+:8] = {win_irq_i, 1'b0};
  end

  // Decode writes
  // A register write keeps the bytes that are not strobed, so the merge
  // starts from the value the register reads back.
  logic wr_status;
  logic wr_ack;
  logic wr_qop_cmd;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic [31:0] merged;

  assign wdata = apb_req_i.pwdata;
  assign wstrb = apb_req_i.pstrb;
  assign merged = merge32(local_rdata, wdata, wstrb);
  assign wr_status = local_wr & (offset == RegIrqStatus);
  assign wr_ack = local_wr & (offset == RegCtrlAck) & wstrb[0];
  assign wr_qop_cmd = local_wr & (offset == RegQopCmd) & wstrb[0];

  assign ack_accept_o = wr_ack & wdata[0];
  assign ack_refuse_o = wr_ack & wdata[1];
  assign shn_done_o = wr_ack & wdata[2];
  assign evt_pop = local_wr & (offset == RegDbEvtPop) & evt_head_valid;

  // Queue operation
  assign qop_valid_o = wr_qop_cmd;
  assign qop_cmd_o = wdata[2:0];
  assign qop_cfg_o = '{
          create: 1'b1,
          qid: qop_qid_q,
          base_pfn: {qop_base_hi_q, qop_base_lo_q},
          qsize: qop_size_q,
          cqid: qop_attr_q[7:0],
          vector: qop_attr_q[15:8],
          ien: qop_attr_q[16],
          prio: qop_attr_q[18:17]
      };

  // Event status bits, set wins over a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_evt_q  <= 1'b0;
      shn_evt_q <= 1'b0;
      ovf_q     <= 1'b0;
    end else if (clr_i) begin
      en_evt_q  <= 1'b0;
      shn_evt_q <= 1'b0;
      ovf_q     <= 1'b0;
    end else begin
      if (en_evt_i) begin
        en_evt_q <= 1'b1;
      end else if (wr_status && wstrb[0] && wdata[IrqEnEvt]) begin
        en_evt_q <= 1'b0;
      end
      if (shn_evt_i) begin
        shn_evt_q <= 1'b1;
      end else if (wr_status && wstrb[0] && wdata[IrqShnEvt]) begin
        shn_evt_q <= 1'b0;
      end
      if (evt_valid_i && !evt_ready) begin
        ovf_q <= 1'b1;
      end else if (wr_status && wstrb[0] && wdata[IrqDbOvf]) begin
        ovf_q <= 1'b0;
      end
    end
  end

  // Firmware settings
  // These are kept across every clear, FLR included.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      qop_qid_q <= '0;
      qop_base_lo_q <= '0;
      qop_base_hi_q <= '0;
      qop_size_q <= '0;
      qop_attr_q <= '0;
      ptr_qid_q <= '0;
    end else if (local_wr) begin
      unique case (offset)
        RegIrqEnable: irq_enable_q <= merged[15:0] & IrqEnableMask;
        RegQopQid: qop_qid_q <= merged[QidW-1:0];
        RegQopBaseLo: qop_base_lo_q <= merged[31:12];
        RegQopBaseHi: qop_base_hi_q <= merged;
        RegQopSize: qop_size_q <= merged[QptrW-1:0];
        RegQopAttr: qop_attr_q <= merged[18:0];
        RegPtrQid: ptr_qid_q <= merged[QidW-1:0];
        default: ;
      endcase
    end
  end

  assign fw_qid_o = ptr_qid_q;

  // Read mux
  always_comb begin
    local_hit   = 1'b1;
    local_rdata = '0;
    unique case (offset)
      RegId: local_rdata = IdValue;
      RegIrqStatus: local_rdata = 32'(irq_status);
      RegIrqEnable: local_rdata = 32'(irq_enable_q);
      RegCtrlAck: local_rdata = '0;
      RegCtrlStatus:
      local_rdata = {
        19'h0, csts_i[3:2], csts_i[1], csts_i[0], cc_i[0], check_i, 1'b0, ctrl_state_i
      };
      RegCc: local_rdata = cc_i;
      RegQopQid: local_rdata = 32'(qop_qid_q);
      RegQopBaseLo: local_rdata = {qop_base_lo_q, 12'h0};
      RegQopBaseHi: local_rdata = qop_base_hi_q;
      RegQopSize: local_rdata = 32'(qop_size_q);
      RegQopAttr: local_rdata = 32'(qop_attr_q);
      RegQopCmd: local_rdata = '0;
      RegQopStatus: local_rdata = {25'h0, qop_reason_i, 2'b00, qop_err_i, qop_busy_i};
      RegDbEvt: begin
        if (evt_head_valid) begin
          local_rdata = {1'b1, 19'h0, evt_head.cq_kind, evt_head.sq_kind, evt_head.qid};
        end
      end
      RegDbEvtValue: begin
        if (evt_head_valid) begin
          local_rdata = {evt_head.cq_value, evt_head.sq_value};
        end
      end
      RegDbEvtPop: local_rdata = '0;
      RegDbEvtCount: local_rdata = 32'(evt_count);
      RegPtrQid: local_rdata = 32'(ptr_qid_q);
      RegPtrSq: local_rdata = {fw_sq_head_i, fw_sq_tail_i};
      RegPtrCq: local_rdata = {fw_cq_tail_i, fw_cq_head_i};
      RegPtrSize: local_rdata = {fw_cq_size_i, fw_sq_size_i};
      RegPtrEn: local_rdata = {30'h0, fw_cq_en_i, fw_sq_en_i};
      default: local_hit = 1'b0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Doorbell event queue
  // --------------------------------------------------------------------------

  // Drop an event that finds the queue full and flag the overflow
  assign evt_in = '{
          qid: evt_qid_i,
          sq_kind: evt_sq_kind_i,
          cq_kind: evt_cq_kind_i,
          sq_value: evt_sq_value_i,
          cq_value: evt_cq_value_i
      };
  assign evt_push = evt_valid_i & evt_ready;

  kh_fifo #(
      .T    (db_evt_t),
      .Depth(EvtDepth)
  ) u_evt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (evt_push),
      .in_ready_o (evt_ready),
      .in_data_i  (evt_in),
      .out_valid_o(evt_head_valid),
      .out_ready_i(evt_pop),
      .out_data_o (evt_head),
      .count_o    (evt_count)
  );

  // --------------------------------------------------------------------------
  // Interrupt
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  assign fw_irq_o = irq_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // APB master holds the access until pready
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=>
      apb_req_i.psel && apb_req_i.penable && $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ));

  // Window requests are held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == ApbFwd && !sel_rsp.ready |=> state_q == ApbFwd && $stable(
      win_q
  ) && $stable(
      addr_q
  ));

  // At most one window request at a time
  for (genvar w = 1; w < 8; w++) begin : g_one_hot
    assert property (@(posedge clk_i) disable iff (!rst_ni) win_req_o[w].valid |-> win_q == 3'(w));
  end

  // A window answers only an accepted request
  for (genvar w = 1; w < 8; w++) begin : g_answer
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      win_rsp_i[w].rvalid |-> win_q == 3'(w) && (state_q == ApbWait || fwd_take));
  end
`endif

endmodule

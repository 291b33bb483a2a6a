// Retire queue and completion path

module kh_cmdctx_cpl
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter int unsigned SetW = 8,
    parameter int unsigned WayW = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Retired I/O tags, with their error flag
    input logic            ret_valid_i,
    input logic [TagW-1:0] ret_tag_i,
    input logic            ret_err_i,

    // First error of an I/O command
    input logic                  err_we_i,
    input logic       [TagW-1:0] err_tag_i,
    input kh_status_t            err_status_i,

    // Firmware completions
    input  logic                  fc_valid_i,
    input  logic       [TagW-1:0] fc_tag_i,
    input  logic       [    31:0] fc_dw0_i,
    input  kh_status_t            fc_status_i,
    output logic                  fc_ready_o,

    // Context read
    output logic            ctx_req_o,
    output logic [TagW-1:0] ctx_tag_o,
    input  logic            ctx_gnt_i,
    input  logic            ctx_rsp_i,
    input  logic [QidW-1:0] ctx_sqid_i,
    input  logic [QidW-1:0] ctx_cqid_i,
    input  logic [CidW-1:0] ctx_cid_i,
    input  logic            ctx_tracked_i,
    input  logic [SetW-1:0] ctx_set_i,
    input  logic [WayW-1:0] ctx_way_i,

    // CID table free
    output logic            free_o,
    output logic [SetW-1:0] free_set_o,
    output logic [WayW-1:0] free_way_o,

    // Completions
    input  kh_cpl_req_t fail_cpl_i,
    input  logic        fail_valid_i,
    output logic        fail_ready_o,
    output kh_cpl_req_t cpl_req_o,
    output logic        cpl_req_valid_o,
    input  logic        cpl_req_ready_i,

    output logic busy_o
);

  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned StatusW = $bits(kh_status_t);
  localparam int unsigned TagAddrW = (NumTags > 1) ? $clog2(NumTags) : 1;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic            err;
  } ret_t;

  // Retire queue
  ret_t                      ret_in;
  logic                      ret_out_valid;
  ret_t                      ret_out;
  logic                      ret_pop;
  logic                      ret_empty;

  // Error RAM
  logic        [StatusW-1:0] eram_rdata;

  // Completion pipeline
  logic                      cp_sel_fw;
  logic                      cp_src_valid;
  logic        [   TagW-1:0] cp_src_tag;
  logic                      cp_need_err;
  logic                      cp_can;
  logic                      cp_issue;
  logic                      cp1_valid_q;
  logic                      cp1_fw_q;
  logic                      cp1_err_q;
  logic        [   TagW-1:0] cp1_tag_q;
  logic        [       31:0] cp1_dw0_q;
  kh_status_t                cp1_status_q;
  logic                      cp2_valid_q;
  kh_cpl_req_t               cp2_q;
  logic                      cp2_free_q;
  logic        [   SetW-1:0] cp2_set_q;
  logic        [   WayW-1:0] cp2_way_q;
  logic                      cp2_push;
  logic                      cfifo_in_valid;
  logic                      cfifo_in_ready;
  kh_cpl_req_t               cfifo_in;
  logic        [        1:0] cfifo_count;

  // Each retire is one S2 and clears the in-flight bit, so a tag is queued at
  // most once and a queue of one entry per tag never fills
  assign ret_in = '{tag: ret_tag_i, err: ret_err_i};

  kh_cmdctx_tagq #(
      .T    (ret_t),
      .Depth(NumTags)
  ) u_ret_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .push_i      (ret_valid_i),
      .push_data_i (ret_in),
      .head_valid_o(ret_out_valid),
      .head_o      (ret_out),
      .pop_i       (ret_pop),
      .empty_o     (ret_empty)
  );

  // First error of each I/O command
  kh_rf_1r1w #(
      .Width(StatusW),
      .Depth(NumTags)
  ) u_err_ram (
      .clk_i  (clk_i),
      .re_i   (cp_issue && cp_need_err),
      .raddr_i(TagAddrW'(cp_src_tag)),
      .rdata_o(eram_rdata),
      .we_i   (err_we_i),
      .waddr_i(TagAddrW'(err_tag_i)),
      .wdata_i(err_status_i)
  );

  // Choose the next completion to look up
  assign cp_sel_fw = fc_valid_i;
  assign cp_src_valid = fc_valid_i || ret_out_valid;
  assign cp_src_tag = cp_sel_fw ? fc_tag_i : ret_out.tag;
  assign cp_need_err = !cp_sel_fw && ret_out.err;
  assign cp_can = !cp1_valid_q && (!cp2_valid_q || cp2_push);
  assign ctx_req_o = cp_src_valid && cp_can;
  assign ctx_tag_o = cp_src_tag;
  assign cp_issue = ctx_req_o && ctx_gnt_i;
  assign fc_ready_o = cp_issue && cp_sel_fw;
  assign ret_pop = cp_issue && !cp_sel_fw;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cp1_valid_q <= 1'b0;
      cp2_valid_q <= 1'b0;
    end else if (clr_i) begin
      cp1_valid_q <= 1'b0;
      cp2_valid_q <= 1'b0;
    end else begin
      cp1_valid_q <= cp_issue;
      if (cp1_valid_q) begin
        cp2_valid_q <= 1'b1;
      end else if (cp2_push) begin
        cp2_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cp_issue) begin
      cp1_fw_q     <= cp_sel_fw;
      cp1_err_q    <= cp_need_err;
      cp1_tag_q    <= cp_src_tag;
      cp1_dw0_q    <= fc_dw0_i;
      cp1_status_q <= fc_status_i;
    end
    if (cp1_valid_q) begin
      cp2_q.tag    <= cp1_tag_q;
      cp2_q.sqid   <= ctx_sqid_i;
      cp2_q.cqid   <= ctx_cqid_i;
      cp2_q.cid    <= ctx_cid_i;
      cp2_q.dw0    <= cp1_fw_q ? cp1_dw0_q : '0;
      cp2_q.status <= cp1_fw_q ? cp1_status_q :
                      cp1_err_q ? kh_status_t'(eram_rdata) : StatusOk;
      cp2_free_q   <= ctx_tracked_i;
      cp2_set_q    <= ctx_set_i;
      cp2_way_q    <= ctx_way_i;
    end
  end

  // Failed entries have the FIFO first
  assign fail_ready_o = cfifo_in_ready;
  assign cp2_push = cp2_valid_q && cfifo_in_ready && !fail_valid_i;
  assign cfifo_in_valid = fail_valid_i || cp2_push;
  assign cfifo_in = fail_valid_i ? fail_cpl_i : cp2_q;

  kh_fifo #(
      .T    (kh_cpl_req_t),
      .Depth(2)
  ) u_cpl_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (cfifo_in_valid),
      .in_ready_o (cfifo_in_ready),
      .in_data_i  (cfifo_in),
      .out_valid_o(cpl_req_valid_o),
      .out_ready_i(cpl_req_ready_i),
      .out_data_o (cpl_req_o),
      .count_o    (cfifo_count)
  );

  // Free the CID entry with the completion
  assign free_o     = cp2_push && cp2_free_q;
  assign free_set_o = cp2_set_q;
  assign free_way_o = cp2_way_q;

  assign busy_o     = !ret_empty || cp1_valid_q || cp2_valid_q || cpl_req_valid_o;

  logic unused_count;
  assign unused_count = ^cfifo_count;

`ifndef SYNTHESIS
  // The context answers the completion read in the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) cp1_valid_q == ctx_rsp_i);

  // Completions are held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    cpl_req_valid_o && !cpl_req_ready_i |=> cpl_req_valid_o && $stable(
      cpl_req_o
  ));
`endif

endmodule

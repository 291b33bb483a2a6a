// Abort by SQID and CID

module kh_cmdctx_abort
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Request from the firmware window
    input  logic            req_valid_i,
    input  logic [QidW-1:0] req_sqid_i,
    input  logic [CidW-1:0] req_cid_i,
    output logic            req_ready_o,

    // CID table lookup
    output logic            cid_req_o,
    output logic [QidW-1:0] cid_sqid_o,
    output logic [CidW-1:0] cid_cid_o,
    input  logic            cid_gnt_i,
    input  logic            cid_rsp_i,
    input  logic            cid_hit_i,
    input  logic [TagW-1:0] cid_tag_i,

    // Context read
    output logic            ctx_req_o,
    output logic [TagW-1:0] ctx_tag_o,
    input  logic            ctx_gnt_i,
    input  logic            ctx_rsp_i,
    input  logic [QidW-1:0] ctx_sqid_i,
    input  logic [CidW-1:0] ctx_cid_i,

    // Context writes that replace the looked-up command
    input logic            ctx_wr_i,
    input logic [TagW-1:0] ctx_wr_tag_i,

    // Pass through the tag state pipeline, which sets the cancel bit at its S2
    output logic            commit_o,
    output logic [TagW-1:0] commit_tag_o,
    input  logic            commit_gnt_i,
    output logic            ok_o,
    input  logic            done_i,
    input  logic            live_i,
    input  logic            err_i,

    // Result
    output logic            res_valid_o,
    output logic [     1:0] res_reason_o,
    output logic [TagW-1:0] res_tag_o,

    output logic busy_o
);

  // Result reasons
  localparam logic [1:0] ResAborted = 2'd0;
  localparam logic [1:0] ResMiss = 2'd1;
  localparam logic [1:0] ResMismatch = 2'd2;
  localparam logic [1:0] ResEarlierError = 2'd3;

  typedef enum logic [2:0] {
    AbIdle,
    AbLookup,
    AbCidWait,
    AbCtx,
    AbCtxWait,
    AbCommit,
    AbPass
  } ab_state_e;

  ab_state_e            state_q;
  ab_state_e            state_d;
  logic      [QidW-1:0] sqid_q;
  logic      [CidW-1:0] cid_q;
  logic      [TagW-1:0] tag_q;
  logic                 match_q;
  logic                 stale_q;
  logic                 watch;
  logic                 wr_hit;

  assign req_ready_o = (state_q == AbIdle) && !clr_i;
  assign cid_req_o = (state_q == AbLookup);
  assign cid_sqid_o = sqid_q;
  assign cid_cid_o = cid_q;
  assign ctx_req_o = (state_q == AbCtx);
  assign ctx_tag_o = tag_q;
  assign wr_hit = ctx_wr_i && (ctx_wr_tag_i == tag_q);
  assign commit_o = (state_q == AbCommit) && !clr_i;
  assign commit_tag_o = tag_q;

  // Cancel only a command that is still the one compared
  // A new command on the tag writes its context, so a context write to the
  // tag from the context read up to the S2 cycle means the tag was reused.
  assign ok_o = (state_q == AbPass) && match_q && !stale_q && !wr_hit;

  // Steps
  always_comb begin
    state_d = state_q;
    case (state_q)
      AbIdle: begin
        if (req_valid_i) begin
          state_d = AbLookup;
        end
      end
      AbLookup: begin
        if (cid_gnt_i) begin
          state_d = AbCidWait;
        end
      end
      AbCidWait: begin
        if (cid_rsp_i) begin
          state_d = cid_hit_i ? AbCtx : AbIdle;
        end
      end
      AbCtx: begin
        if (ctx_gnt_i) begin
          state_d = AbCtxWait;
        end
      end
      AbCtxWait: begin
        if (ctx_rsp_i) begin
          state_d = AbCommit;
        end
      end
      AbCommit: begin
        if (commit_gnt_i) begin
          state_d = AbPass;
        end
      end
      AbPass: begin
        if (done_i) begin
          state_d = AbIdle;
        end
      end
      default: state_d = AbIdle;
    endcase
  end

  // A context write to the tag after its read means the tag was reused
  assign watch = (state_q == AbCtxWait) || (state_q == AbCommit) || (state_q == AbPass);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AbIdle;
      stale_q <= 1'b0;
      match_q <= 1'b0;
      res_valid_o <= 1'b0;
      res_reason_o <= ResAborted;
    end else if (clr_i) begin
      state_q <= AbIdle;
      stale_q <= 1'b0;
      match_q <= 1'b0;
      res_valid_o <= 1'b0;
      res_reason_o <= ResAborted;
    end else begin
      state_q <= state_d;
      res_valid_o <= 1'b0;
      if (state_q == AbCtx) begin
        stale_q <= ctx_gnt_i && wr_hit;
      end else if (watch && wr_hit) begin
        stale_q <= 1'b1;
      end
      if (state_q == AbCtxWait && ctx_rsp_i) begin
        match_q <= (ctx_sqid_i == sqid_q) && (ctx_cid_i == cid_q);
      end
      if (state_q == AbCidWait && cid_rsp_i && !cid_hit_i) begin
        res_valid_o  <= 1'b1;
        res_reason_o <= ResMiss;
      end
      if (state_q == AbPass && done_i) begin
        res_valid_o <= 1'b1;
        if (!ok_o || !live_i) begin
          res_reason_o <= ResMismatch;
        end else if (err_i) begin
          res_reason_o <= ResEarlierError;
        end else begin
          res_reason_o <= ResAborted;
        end
      end
    end
  end

  // Request and looked-up tag
  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_ready_o) begin
      sqid_q <= req_sqid_i;
      cid_q  <= req_cid_i;
    end
    if (state_q == AbCidWait && cid_rsp_i) begin
      tag_q <= cid_tag_i;
    end
  end

  assign res_tag_o = tag_q;
  assign busy_o = (state_q != AbIdle);

`ifndef SYNTHESIS
  // Tags fit the tag field
  initial begin
    assert (Cfg.num_tags <= (1 << TagW))
    else $fatal(1, "kh_cmdctx_abort: num_tags does not fit TagW");
  end

  // Each lookup is answered
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    state_q == AbCidWait |-> ##[0:2] cid_rsp_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    state_q == AbCtxWait |-> ctx_rsp_i);

  // One result per request
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) res_valid_o |=> !res_valid_o);

  // The pass comes back from S2 two cycles after it is taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    commit_o && commit_gnt_i |-> ##2 done_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) done_i |-> state_q == AbPass);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    commit_gnt_i |-> state_q == AbCommit);
`endif

endmodule

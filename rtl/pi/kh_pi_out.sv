// PI output stage

module kh_pi_out
  import kh_pkg::*;
#(
    parameter type beat_t = kh_pkg::kh_beat_t,
    parameter type evt_t  = kh_pkg::kh_evt_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic active_i,

    // Beat offered by the side
    input  beat_t cand_i,
    input  logic  cand_valid_i,
    output logic  cand_ready_o,

    // First failure of the chunk, offered with the chunk's final beat
    input logic            fail_i,
    input logic [TagW-1:0] tag_i,
    input logic [     7:0] err_sc_i,
    input logic            held_i,

    output beat_t out_o,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output evt_t  evt_o,
    output logic  evt_valid_o,
    input  logic  evt_ready_i,
    output logic  busy_o
);

  evt_t evt_q;
  logic evt_valid_q;
  logic posted_q;
  logic post;
  logic pass;
  logic skid_ready;

  // Post the event of a failed chunk first, and hold its final beat until the
  // event has left the unit, so kh_cmdctx takes the error before any done
  // event that the beat leads to
  assign post = cand_valid_i && fail_i && !posted_q;
  assign pass = !fail_i || (posted_q && !evt_valid_q && !held_i);
  assign cand_ready_o = skid_ready && pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_q <= 1'b0;
    end else if (clr_i) begin
      posted_q <= 1'b0;
    end else if (post) begin
      posted_q <= 1'b1;
    end else if (cand_valid_i && fail_i && cand_ready_o) begin
      posted_q <= 1'b0;
    end
  end

  // Output skid
  kh_skid #(
      .T(beat_t)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (cand_valid_i && pass),
      .in_ready_o (skid_ready),
      .in_data_i  (cand_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o)
  );

  // Post the failure event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
    end else if (clr_i) begin
      evt_valid_q <= 1'b0;
    end else if (post) begin
      evt_valid_q <= 1'b1;
    end else if (evt_ready_i) begin
      evt_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (post) begin
      evt_q.kind       <= EvError;
      evt_q.tag        <= tag_i;
      evt_q.status     <= StatusOk;
      evt_q.status.sct <= SctMedia;
      evt_q.status.sc  <= err_sc_i;
    end
  end

  assign evt_o = evt_q;
  assign evt_valid_o = evt_valid_q;
  assign busy_o = active_i || out_valid_o || evt_valid_q || posted_q;

`ifndef SYNTHESIS
  // A new event never replaces one that waits
  assert property (@(posedge clk_i) disable iff (!rst_ni) post |-> !evt_valid_q && !held_i);

  // The final beat of a failed chunk waits for its event to leave the unit
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    cand_valid_i && fail_i && cand_ready_o |-> posted_q && !evt_valid_q && !held_i);

  // Event held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(
      evt_o
  ));

  // Output beats held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ));
`endif

endmodule

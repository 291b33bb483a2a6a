// Protection information

module kh_pi
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type beat_t = kh_pkg::kh_beat_t,
    parameter type evt_t = kh_pkg::kh_evt_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  clr_i,
    output logic  busy_o,
    input  beat_t wr_beat_i,
    input  logic  wr_beat_valid_i,
    output logic  wr_beat_ready_o,
    output beat_t wr_beat_o,
    output logic  wr_beat_valid_o,
    input  logic  wr_beat_ready_i,
    input  beat_t rd_beat_i,
    input  logic  rd_beat_valid_i,
    output logic  rd_beat_ready_o,
    output beat_t rd_beat_o,
    output logic  rd_beat_valid_o,
    input  logic  rd_beat_ready_i,
    output evt_t  evt_o,
    output logic  evt_valid_o,
    input  logic  evt_ready_i
);

  if (Cfg.pi_en) begin : g_pi
    evt_t wr_evt;
    logic wr_evt_valid;
    logic wr_evt_ready;
    logic wr_busy;
    evt_t rd_evt;
    logic rd_evt_valid;
    logic rd_evt_ready;
    logic rd_busy;
    evt_t evt_q;
    logic evt_valid_q;
    logic evt_free;
    logic pick_rd;
    logic last_rd_q;

    // Write side
    kh_pi_wr #(
        .beat_t(beat_t),
        .evt_t (evt_t)
    ) u_wr (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (clr_i),
        .in_i       (wr_beat_i),
        .in_valid_i (wr_beat_valid_i),
        .in_ready_o (wr_beat_ready_o),
        .out_o      (wr_beat_o),
        .out_valid_o(wr_beat_valid_o),
        .out_ready_i(wr_beat_ready_i),
        .evt_o      (wr_evt),
        .evt_valid_o(wr_evt_valid),
        .evt_ready_i(wr_evt_ready),
        .evt_held_i (evt_valid_q && !last_rd_q),
        .busy_o     (wr_busy)
    );

    // Read side
    kh_pi_rd #(
        .beat_t(beat_t),
        .evt_t (evt_t)
    ) u_rd (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (clr_i),
        .in_i       (rd_beat_i),
        .in_valid_i (rd_beat_valid_i),
        .in_ready_o (rd_beat_ready_o),
        .out_o      (rd_beat_o),
        .out_valid_o(rd_beat_valid_o),
        .out_ready_i(rd_beat_ready_i),
        .evt_o      (rd_evt),
        .evt_valid_o(rd_evt_valid),
        .evt_ready_i(rd_evt_ready),
        .evt_held_i (evt_valid_q && last_rd_q),
        .busy_o     (rd_busy)
    );

    // Merge events, alternating when both wait
    assign evt_free = !evt_valid_q || evt_ready_i;
    assign pick_rd = rd_evt_valid && (!wr_evt_valid || !last_rd_q);
    assign wr_evt_ready = evt_free && wr_evt_valid && !pick_rd;
    assign rd_evt_ready = evt_free && pick_rd;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        evt_valid_q <= 1'b0;
        last_rd_q   <= 1'b0;
      end else if (clr_i) begin
        evt_valid_q <= 1'b0;
        last_rd_q   <= 1'b0;
      end else if (evt_free) begin
        evt_valid_q <= wr_evt_valid || rd_evt_valid;
        if (wr_evt_valid || rd_evt_valid) begin
          last_rd_q <= pick_rd;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (evt_free && (wr_evt_valid || rd_evt_valid)) begin
        evt_q <= pick_rd ? rd_evt : wr_evt;
      end
    end

    assign evt_o = evt_q;
    assign evt_valid_o = evt_valid_q;
    assign busy_o = wr_busy || rd_busy || evt_valid_q;

`ifndef SYNTHESIS
    // Event held until taken
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(
        evt_o
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni) evt_valid_o |-> evt_o.kind == EvError);
`endif
  end else begin : g_lean
    logic ready_q;

    // Leave reset before taking anything
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q <= 1'b0;
      end else begin
        ready_q <= 1'b1;
      end
    end

    // Pass both streams through a register stage
    logic wr_skid_ready;
    logic rd_skid_ready;

    kh_skid #(
        .T(beat_t)
    ) u_wr (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (clr_i),
        .in_valid_i (wr_beat_valid_i && ready_q),
        .in_ready_o (wr_skid_ready),
        .in_data_i  (wr_beat_i),
        .out_valid_o(wr_beat_valid_o),
        .out_ready_i(wr_beat_ready_i),
        .out_data_o (wr_beat_o)
    );

    kh_skid #(
        .T(beat_t)
    ) u_rd (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (clr_i),
        .in_valid_i (rd_beat_valid_i && ready_q),
        .in_ready_o (rd_skid_ready),
        .in_data_i  (rd_beat_i),
        .out_valid_o(rd_beat_valid_o),
        .out_ready_i(rd_beat_ready_i),
        .out_data_o (rd_beat_o)
    );

    assign wr_beat_ready_o = wr_skid_ready && ready_q;
    assign rd_beat_ready_o = rd_skid_ready && ready_q;
    logic unused_evt_ready;

    assign evt_o = '0;
    assign evt_valid_o = 1'b0;
    assign unused_evt_ready = evt_ready_i;
    assign busy_o = wr_beat_valid_o || rd_beat_valid_o;

`ifndef SYNTHESIS
    // No events without PI
    assert property (@(posedge clk_i) disable iff (!rst_ni) !evt_valid_o);
`endif
  end

endmodule

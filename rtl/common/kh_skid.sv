// Skid buffer

module kh_skid #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clr_i,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic push;
  logic pop;
  logic out_free;
  logic out_valid_q;
  T     out_data_q;
  logic skid_valid_q;
  T     skid_data_q;
  logic alive_q;

  // Hold ready low in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Handshakes
  // Input ready comes from the skid register alone, so nothing combinational
  // runs from out_ready_i back to in_ready_o. It is also dropped during a clear
  // and in reset.
  assign in_ready_o = alive_q & ~skid_valid_q & ~clr_i;
  assign push = in_valid_i & in_ready_o;
  assign pop = out_valid_q & out_ready_i;
  assign out_free = ~out_valid_q | pop;

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (clr_i) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q | push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  // Data
  always_ff @(posedge clk_i) begin
    if (out_free && (skid_valid_q || push)) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!out_free && push) begin
      skid_data_q <= in_data_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

`ifndef SYNTHESIS
  // Skid entry used only behind a valid output
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> out_valid_q);

  // Output held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));

  // Input held by the sender until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ));
`endif

endmodule

// Model self-test top

module kh_dv_selftest (
    input  logic       clk_i,
    input  logic       rst_ni,
    output logic [7:0] count_o
);

  // Count edges, so the C++ side can see that the clock runs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_o <= '0;
    end else begin
      count_o <= count_o + 8'd1;
    end
  end

endmodule

// Reset synchronizer

module kh_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_en_i,
    output logic rst_no
);

  logic [1:0] sync_q;
  logic       bypass;

  // Assert at once, release after two edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // Hand reset control to the tester in scan mode
  // Build the bypass from kept cells as an OR with the released flop, because
  // a mapped multiplexer has a static-1 hazard that can pulse the block reset
  // when test_en_i falls with rst_ni high.
`ifdef SYNTHESIS
  (* keep *)
  AND2x2_ASAP7_75t_R u_bypass_and (
      .A(test_en_i),
      .B(rst_ni),
      .Y(bypass)
  );

  (* keep *)
  OR2x2_ASAP7_75t_R u_bypass_or (
      .A(sync_q[1]),
      .B(bypass),
      .Y(rst_no)
  );
`else
  assign bypass = test_en_i & rst_ni;
  assign rst_no = sync_q[1] | bypass;
`endif

endmodule

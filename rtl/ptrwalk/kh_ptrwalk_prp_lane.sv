// PRP list lane position

module kh_ptrwalk_prp_lane #(
    parameter int unsigned Lane = 0
) (
    input  logic [1:0] beat_i,
    input  logic [1:0] first_i,
    input  logic [3:0] count_i,
    input  logic       link_i,
    output logic       hit_o,
    output logic       link_o
);

  logic [4:0] pos;
  logic [4:0] idx;

  // Place the entry in lane order behind the group's first entry
  assign pos = {1'b0, beat_i, 2'b00} + 5'(Lane);
  assign idx = pos - 5'(first_i);
  assign hit_o = (pos >= 5'(first_i)) & (idx < 5'(count_i));
  assign link_o = link_i & (idx == 5'(count_i) - 5'd1);

endmodule

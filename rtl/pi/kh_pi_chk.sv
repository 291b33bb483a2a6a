// PI record check

module kh_pi_chk (
    input  logic [63:0] record_i,
    input  logic [15:0] guard_i,
    input  logic [ 1:0] pi_type_i,
    input  logic [ 2:0] prchk_i,
    input  logic [15:0] app_tag_i,
    input  logic [15:0] app_mask_i,
    input  logic [31:0] ref_tag_i,
    output logic        guard_fail_o,
    output logic        app_fail_o,
    output logic        ref_fail_o
);

  localparam logic [1:0] PiType3 = 2'd3;

  logic [15:0] rec_guard;
  logic [15:0] rec_app;
  logic [31:0] rec_ref;
  logic        escape;

  // Unpack big-endian fields from stream byte order
  assign rec_guard = {record_i[7:0], record_i[15:8]};
  assign rec_app = {record_i[23:16], record_i[31:24]};
  assign rec_ref = {record_i[39:32], record_i[47:40], record_i[55:48], record_i[63:56]};

  // Detect escape values
  assign escape = (pi_type_i == PiType3) ? ((rec_app == 16'hffff) && (rec_ref == 32'hffff_ffff)) :
                                           (rec_app == 16'hffff);

  // Compare fields
  assign guard_fail_o = (pi_type_i != '0) && !escape && prchk_i[2] && (rec_guard != guard_i);
  assign app_fail_o = (pi_type_i != '0) && !escape && prchk_i[1] &&
      (((rec_app ^ app_tag_i) & app_mask_i) != '0);
  assign ref_fail_o = (pi_type_i != '0) && (pi_type_i != PiType3) && !escape && prchk_i[0] &&
      (rec_ref != ref_tag_i);

endmodule

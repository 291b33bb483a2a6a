// T10-DIF guard step over one beat

module kh_pi_crc #(
    parameter int unsigned DataW = kh_pkg::BeatW
) (
    input  logic [     15:0] crc_i,
    input  logic [DataW-1:0] data_i,
    output logic [     15:0] crc_o
);

  localparam int unsigned InW = DataW + 16;
  localparam logic [15:0] Poly = kh_pkg::CrcT10DifPoly;

  typedef logic [15:0][InW-1:0] matrix_t;

  // Build the XOR matrix at elaboration by running the bit-serial CRC on
  // symbolic inputs. Each row names the input bits that feed one CRC bit.
  // Bytes are taken in order from bit 0 upward, each byte MSB first.
  function automatic matrix_t crc_matrix();
    logic [15:0][InW-1:0] state;
    logic [InW-1:0] feedback;
    logic [InW-1:0] data_bit;
    for (int i = 0; i < 16; i++) begin
      state[i] = '0;
      state[i][DataW+i] = 1'b1;
    end
    for (int byte_idx = 0; byte_idx < DataW / 8; byte_idx++) begin
      for (int bit_idx = 7; bit_idx >= 0; bit_idx--) begin
        data_bit = '0;
        data_bit[8*byte_idx+bit_idx] = 1'b1;
        feedback = state[15] ^ data_bit;
        for (int i = 15; i > 0; i--) begin
          state[i] = state[i-1] ^ (Poly[i] ? feedback : '0);
        end
        state[0] = Poly[0] ? feedback : '0;
      end
    end
    return state;
  endfunction

  localparam matrix_t Matrix = crc_matrix();

  // Reduce each row
  for (genvar i = 0; i < 16; i++) begin : g_bit
    assign crc_o[i] = ^(Matrix[i] &{crc_i, data_i});
  end

endmodule

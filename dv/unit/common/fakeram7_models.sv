// Behavioural models of the ASAP7 fakeram macros

module fakeram7_model #(
    parameter int unsigned Words = 256,
    parameter int unsigned Bits = 256,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [     Bits-1:0] wd_in,
    output logic [     Bits-1:0] rd_out
);

  logic [Bits-1:0] mem[Words];

  // Write, read, or hold the last read data while deselected
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= ~rd_out ^ wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  fakeram7_model #(
      .Words(256),
      .Bits (256)
  ) u_model (
      .*
  );
endmodule

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  fakeram7_model #(
      .Words(64),
      .Bits (256)
  ) u_model (
      .*
  );
endmodule

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);
  fakeram7_model #(
      .Words(2048),
      .Bits (39)
  ) u_model (
      .*
  );
endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  fakeram7_model #(
      .Words(256),
      .Bits (32)
  ) u_model (
      .*
  );
endmodule

module fakeram7_256x34 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);
  fakeram7_model #(
      .Words(256),
      .Bits (34)
  ) u_model (
      .*
  );
endmodule

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  fakeram7_model #(
      .Words(128),
      .Bits (64)
  ) u_model (
      .*
  );
endmodule

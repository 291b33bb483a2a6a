// Behavioural models of the ASAP7 fakeram and fakeregfile macros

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

module fakeregfile_model #(
    parameter int unsigned Words = 64,
    parameter int unsigned Bits = 64,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 rclk,
    input  logic                 wclk,
    input  logic                 ren_in,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] raddr_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [     Bits-1:0] wdata_in,
    input  logic [     Bits-1:0] wmask_in,
    output logic [     Bits-1:0] rdata_out
);

  logic [Bits-1:0] mem[Words];

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read old data, and scramble the output while not read
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= ~rdata_out;
    end
  end

endmodule

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 4:0] raddr_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    output logic [45:0] rdata_out
);
  fakeregfile_model #(
      .Words(32),
      .Bits (46)
  ) u_model (
      .*
  );
endmodule

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);
  fakeregfile_model #(
      .Words(64),
      .Bits (64)
  ) u_model (
      .*
  );
endmodule

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);
  fakeregfile_model #(
      .Words(128),
      .Bits (64)
  ) u_model (
      .*
  );
endmodule

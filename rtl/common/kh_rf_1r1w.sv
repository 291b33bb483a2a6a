// Register file with one read and one write port

module kh_rf_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 128,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  // ASAP7 fakeregfile macros as words, bits and area in nm2
  localparam int unsigned NumMacros = 3;
  localparam int unsigned MacroWords[NumMacros] = '{32, 64, 128};
  localparam int unsigned MacroBits[NumMacros] = '{46, 64, 64};
  localparam longint unsigned MacroArea[NumMacros] = '{102144, 234080, 280896};

  // Pick the macro whose tiles take the least area
  function automatic int unsigned pick_macro(int unsigned width, int unsigned depth);
    longint unsigned best_area;
    int unsigned best;
    best = 0;
    best_area = '1;
    for (int unsigned m = 0; m < NumMacros; m++) begin
      int unsigned tiles;
      longint unsigned area;
      tiles = ((depth + MacroWords[m] - 1) / MacroWords[m]) *
              ((width + MacroBits[m] - 1) / MacroBits[m]);
      area = 64'(tiles) * MacroArea[m];
      if (area < best_area) begin
        best = m;
        best_area = area;
      end
    end
    return best;
  endfunction

  // Use macros above 16 entries in synthesis, flops below
`ifdef SYNTHESIS
  localparam bit UseMacro = Depth > 16;
  localparam bit ScrambleIdle = 1'b0;
`else
  localparam bit UseMacro = 1'b0;
  localparam bit ScrambleIdle = 1'b1;
`endif

  if (UseMacro) begin : g_macro
    localparam int unsigned Pick = pick_macro(Width, Depth);
    localparam int unsigned Words = MacroWords[Pick];
    localparam int unsigned Bits = MacroBits[Pick];
    localparam int unsigned Rows = (Depth + Words - 1) / Words;
    localparam int unsigned Cols = (Width + Bits - 1) / Bits;
    localparam int unsigned WordAddrWidth = $clog2(Words);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [         Rows-1:0]                row_re;
    logic [         Rows-1:0]                row_we;
    logic [         Rows-1:0][Cols*Bits-1:0] row_rdata;
    logic [    Cols*Bits-1:0]                wdata_wide;
    logic [WordAddrWidth-1:0]                rword;
    logic [WordAddrWidth-1:0]                wword;
    logic [     RowWidth-1:0]                rrow;
    logic [     RowWidth-1:0]                wrow;
    logic [     RowWidth-1:0]                rrow_q;

    // Split both addresses into tile row and word
    assign wdata_wide = (Cols * Bits)'(wdata_i);
    if (AddrWidth > WordAddrWidth) begin : g_rows
      assign rword = raddr_i[WordAddrWidth-1:0];
      assign wword = waddr_i[WordAddrWidth-1:0];
      assign rrow  = RowWidth'(raddr_i[AddrWidth-1:WordAddrWidth]);
      assign wrow  = RowWidth'(waddr_i[AddrWidth-1:WordAddrWidth]);
    end else begin : g_one_row
      assign rword = WordAddrWidth'(raddr_i);
      assign wword = WordAddrWidth'(waddr_i);
      assign rrow  = '0;
      assign wrow  = '0;
    end

    // Enable only the addressed row of tiles on each port
    for (genvar r = 0; r < Rows; r++) begin : g_row_en
      assign row_re[r] = re_i && (rrow == RowWidth'(r));
      assign row_we[r] = we_i && (wrow == RowWidth'(r));
    end

    // Remember the row of the last read
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= rrow;
      end
    end

    assign rdata_o = row_rdata[rrow_q][Width-1:0];

    // Tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Pick == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re[r]),
              .wen_in   (row_we[r]),
              .raddr_in (rword),
              .waddr_in (wword),
              .wdata_in (wdata_wide[c*Bits+:Bits]),
              .wmask_in ({Bits{1'b1}}),
              .rdata_out(row_rdata[r][c*Bits+:Bits])
          );
        end else if (Pick == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re[r]),
              .wen_in   (row_we[r]),
              .raddr_in (rword),
              .waddr_in (wword),
              .wdata_in (wdata_wide[c*Bits+:Bits]),
              .wmask_in ({Bits{1'b1}}),
              .rdata_out(row_rdata[r][c*Bits+:Bits])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re[r]),
              .wen_in   (row_we[r]),
              .raddr_in (rword),
              .waddr_in (wword),
              .wdata_in (wdata_wide[c*Bits+:Bits]),
              .wmask_in ({Bits{1'b1}}),
              .rdata_out(row_rdata[r][c*Bits+:Bits])
          );
        end
      end
    end
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // Write port
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Read port, old data on a read of the entry being written
    // Read data is promised only in the cycle after a read, because the
    // macros do not state that they hold it. The simulation model scrambles
    // it in every other cycle to catch a reader that relies on it.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end else if (ScrambleIdle) begin
        rdata_q <= ~rdata_q;
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  // Addresses in range
  assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < Depth));
  assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < Depth));
`endif

endmodule

// Single-port RAM wrapper

module kh_sram_sp #(
    parameter int unsigned Width = 256,
    parameter int unsigned Depth = 512,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // ASAP7 fakeram macros as words and bits
  localparam int unsigned NumMacros = 6;
  localparam int unsigned MacroWords[NumMacros] = '{256, 64, 2048, 256, 256, 128};
  localparam int unsigned MacroBits[NumMacros] = '{256, 256, 39, 32, 34, 64};

  // Pick the macro with the fewest bits in total, then the fewest tiles
  function automatic int unsigned pick_macro(int unsigned width, int unsigned depth);
    longint unsigned best_bits;
    int unsigned best_tiles;
    int unsigned best;
    best = 0;
    best_bits = '1;
    best_tiles = '1;
    for (int unsigned m = 0; m < NumMacros; m++) begin
      int unsigned rows;
      int unsigned cols;
      longint unsigned bits;
      rows = (depth + MacroWords[m] - 1) / MacroWords[m];
      cols = (width + MacroBits[m] - 1) / MacroBits[m];
      bits = longint'(rows) * cols * MacroWords[m] * MacroBits[m];
      if (bits < best_bits || (bits == best_bits && rows * cols < best_tiles)) begin
        best = m;
        best_bits = bits;
        best_tiles = rows * cols;
      end
    end
    return best;
  endfunction

  // Place arrays over 4,096 bits in macros, because synthesis refuses them as flops
`ifdef SYNTHESIS
  localparam bit UseMacro = (Width * Depth) > 4096;
  localparam bit ScrambleAfterWrite = 1'b0;
`else
  localparam bit UseMacro = 1'b0;
  localparam bit ScrambleAfterWrite = 1'b1;
`endif

  if (UseMacro) begin : g_macro
    localparam int unsigned Pick = pick_macro(Width, Depth);
    localparam int unsigned Words = MacroWords[Pick];
    localparam int unsigned Bits = MacroBits[Pick];
    localparam int unsigned Rows = (Depth + Words - 1) / Words;
    localparam int unsigned Cols = (Width + Bits - 1) / Bits;
    localparam int unsigned WordAddrWidth = $clog2(Words);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [         Rows-1:0]                row_en;
    logic [         Rows-1:0][Cols*Bits-1:0] row_rdata;
    logic [    Cols*Bits-1:0]                wdata_wide;
    logic [WordAddrWidth-1:0]                word_addr;
    logic [     RowWidth-1:0]                row_sel;
    logic [     RowWidth-1:0]                row_sel_q;

    // Split the address into tile row and word
    assign wdata_wide = (Cols * Bits)'(wdata_i);
    if (AddrWidth > WordAddrWidth) begin : g_rows
      assign word_addr = addr_i[WordAddrWidth-1:0];
      assign row_sel   = RowWidth'(addr_i[AddrWidth-1:WordAddrWidth]);
    end else begin : g_one_row
      assign word_addr = WordAddrWidth'(addr_i);
      assign row_sel   = '0;
    end

    // Select only the addressed row of tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row_en
      assign row_en[r] = en_i && (row_sel == RowWidth'(r));
    end

    // Remember the row of the last read
    // Holding read data while en_i is low assumes that a macro keeps rd_out
    // while ce_in is low, which the PDK does not state.
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        row_sel_q <= row_sel;
      end
    end

    assign rdata_o = row_rdata[row_sel_q][Width-1:0];

    // Tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Pick == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en[r]),
              .we_in  (we_i),
              .addr_in(word_addr),
              .wd_in  (wdata_wide[c*Bits+:Bits]),
              .rd_out (row_rdata[r][c*Bits+:Bits])
          );
        end else if (Pick == 1) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en[r]),
              .we_in  (we_i),
              .addr_in(word_addr),
              .wd_in  (wdata_wide[c*Bits+:Bits]),
              .rd_out (row_rdata[r][c*Bits+:Bits])
          );
        end else if (Pick == 2) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en[r]),
              .we_in  (we_i),
              .addr_in(word_addr),
              .wd_in  (wdata_wide[c*Bits+:Bits]),
              .rd_out (row_rdata[r][c*Bits+:Bits])
          );
        end else if (Pick == 3) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en[r]),
              .we_in  (we_i),
              .addr_in(word_addr),
              .wd_in  (wdata_wide[c*Bits+:Bits]),
              .rd_out (row_rdata[r][c*Bits+:Bits])
          );
        end else if (Pick == 4) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en[r]),
              .we_in  (we_i),
              .addr_in(word_addr),
              .wd_in  (wdata_wide[c*Bits+:Bits]),
              .rd_out (row_rdata[r][c*Bits+:Bits])
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en[r]),
              .we_in  (we_i),
              .addr_in(word_addr),
              .wd_in  (wdata_wide[c*Bits+:Bits]),
              .rd_out (row_rdata[r][c*Bits+:Bits])
          );
        end
      end
    end
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // Write port
    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    // Read port
    // The macros do not promise read data after a write, so the simulation
    // model scrambles it to catch a reader that relies on it.
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end else if (ScrambleAfterWrite && en_i && we_i) begin
        rdata_q <= ~wdata_i ^ rdata_q;
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  // Address in range
  assert property (@(posedge clk_i) en_i |-> (32'(addr_i) < Depth));
`endif

endmodule

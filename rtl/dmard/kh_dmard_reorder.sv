// Read reorder RAM

module kh_dmard_reorder #(
    parameter int unsigned NumTags = 64,
    parameter int unsigned QueueDepth = 4,
    localparam int unsigned TagWidth = $clog2(NumTags),
    localparam int unsigned BurstBeats = 16,
    localparam int unsigned BeatIdxWidth = $clog2(BurstBeats),
    localparam int unsigned NumBanks = 4,
    localparam int unsigned BankRows = NumTags * BurstBeats / NumBanks,
    localparam int unsigned RowWidth = $clog2(BankRows),
    localparam int unsigned DataWidth = kh_pkg::BeatW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Burst allocation
    input logic                    alloc_i,
    input logic [    TagWidth-1:0] alloc_tag_i,
    input logic [BeatIdxWidth-1:0] alloc_last_beat_i,

    // R beats
    input  logic                 r_valid_i,
    output logic                 r_ready_o,
    input  logic [ TagWidth-1:0] r_tag_i,
    input  logic [DataWidth-1:0] r_data_i,
    input  logic                 r_err_i,
    input  logic                 r_last_i,

    // Burst state
    output logic [ NumTags-1:0] done_o,
    output logic                err_valid_o,
    output logic [TagWidth-1:0] err_tag_o,

    // Drain reads
    output logic [    NumBanks-1:0] rd_ok_o,
    input  logic                    rd_i,
    input  logic [    TagWidth-1:0] rd_tag_i,
    input  logic [BeatIdxWidth-1:0] rd_beat_i,
    output logic [   DataWidth-1:0] rd_data_o,

    output logic busy_o
);

  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned RowsPerTag = BurstBeats / NumBanks;

  typedef struct packed {
    logic [RowWidth-1:0]  row;
    logic [DataWidth-1:0] data;
  } wr_entry_t;

  logic      [     NumTags-1:0][   BeatIdxWidth-1:0] rx_beat_q;
  logic      [     NumTags-1:0][   BeatIdxWidth-1:0] last_beat_q;
  logic      [    NumBanks-1:0][       BankRows-1:0] written_q;
  logic      [     NumTags-1:0]                      done_q;
  logic      [BeatIdxWidth-1:0]                      r_beat;
  logic      [    NumBanks-1:0]                      wq_in_valid;
  logic      [    NumBanks-1:0]                      wq_in_ready;
  wr_entry_t                                         r_entry;
  logic      [    NumBanks-1:0]                      wq_out_valid;
  logic      [    NumBanks-1:0]                      wq_out_ready;
  wr_entry_t [    NumBanks-1:0]                      wq_out;
  logic      [    NumBanks-1:0][QueueCountWidth-1:0] wq_count;
  logic      [    NumBanks-1:0]                      bank_rd;
  logic      [    NumBanks-1:0]                      bank_wr;
  logic      [    NumBanks-1:0]                      bank_en;
  logic      [    NumBanks-1:0][       RowWidth-1:0] bank_addr;
  logic      [    NumBanks-1:0][      DataWidth-1:0] bank_rdata;
  logic      [             1:0]                      rd_bank_q;
  logic                                              err_valid_q;
  logic      [    TagWidth-1:0]                      err_tag_q;
  logic                                              r_take;

  // Accept R only while every bank queue has room, so no beat is ever refused
  assign r_ready_o = &wq_in_ready;
  assign r_take = r_valid_i & r_ready_o;
  assign r_beat = rx_beat_q[r_tag_i];
  assign r_entry.row = {r_tag_i, r_beat[BeatIdxWidth-1:2]};
  assign r_entry.data = r_data_i;

  // Count beats per tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_beat_q <= '0;
    end else if (clr_i) begin
      rx_beat_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (alloc_i && alloc_tag_i == TagWidth'(t)) begin
          rx_beat_q[t] <= '0;
        end else if (r_take && r_tag_i == TagWidth'(t)) begin
          rx_beat_q[t] <= rx_beat_q[t] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      last_beat_q[alloc_tag_i] <= alloc_last_beat_i;
    end
  end

  // Report a slave error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else if (clr_i) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= r_take & r_err_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take && r_err_i) begin
      err_tag_q <= r_tag_i;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_tag_o   = err_tag_q;

  // Queue writes per bank
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign wq_in_valid[b] = r_take & (r_beat[1:0] == 2'(b));

    kh_fifo #(
        .T    (wr_entry_t),
        .Depth(QueueDepth)
    ) u_wr_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (clr_i),
        .in_valid_i (wq_in_valid[b]),
        .in_ready_o (wq_in_ready[b]),
        .in_data_i  (r_entry),
        .out_valid_o(wq_out_valid[b]),
        .out_ready_i(wq_out_ready[b]),
        .out_data_o (wq_out[b]),
        .count_o    (wq_count[b])
    );

    // Give the drain the bank unless the queue is nearly full
    assign rd_ok_o[b] = (wq_count[b] < QueueCountWidth'(QueueDepth - 1));
    assign bank_rd[b] = rd_i & (rd_beat_i[1:0] == 2'(b));
    assign bank_wr[b] = wq_out_valid[b] & ~bank_rd[b];
    assign wq_out_ready[b] = bank_wr[b];
    assign bank_en[b] = bank_rd[b] | bank_wr[b];
    assign bank_addr[b] = bank_rd[b] ? {rd_tag_i, rd_beat_i[BeatIdxWidth-1:2]} : wq_out[b].row;

    kh_sram_sp #(
        .Width(DataWidth),
        .Depth(BankRows)
    ) u_bank (
        .clk_i  (clk_i),
        .en_i   (bank_en[b]),
        .we_i   (bank_wr[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(wq_out[b].data),
        .rdata_o(bank_rdata[b])
    );

    // Mark written rows
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q[b] <= '0;
      end else if (clr_i) begin
        written_q[b] <= '0;
      end else begin
        for (int unsigned r = 0; r < BankRows; r++) begin
          if (alloc_i && alloc_tag_i == TagWidth'(r / RowsPerTag)) begin
            written_q[b][r] <= 1'b0;
          end else if (bank_wr[b] && wq_out[b].row == RowWidth'(r)) begin
            written_q[b][r] <= 1'b1;
          end
        end
      end
    end
  end

  // Burst complete once every expected row is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else if (clr_i) begin
      done_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        logic all_written;
        all_written = 1'b1;
        for (int unsigned j = 0; j < BurstBeats; j++) begin
          if (BeatIdxWidth'(j) <= last_beat_q[t] &&
              !written_q[j%NumBanks][t*RowsPerTag+j/NumBanks]) begin
            all_written = 1'b0;
          end
        end
        done_q[t] <= all_written & ~(alloc_i && alloc_tag_i == TagWidth'(t));
      end
    end
  end

  assign done_o = done_q;

  // Return read data from the bank that was read
  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      rd_bank_q <= rd_beat_i[1:0];
    end
  end

  assign rd_data_o = bank_rdata[rd_bank_q];

  assign busy_o = |wq_out_valid;

`ifndef SYNTHESIS
  // Drain reads only a free bank and a finished burst
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_i |-> rd_ok_o[rd_beat_i[1:0]] && done_q[rd_tag_i]);

  // Beats stay inside the burst and the last one carries RLAST
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_take |-> r_beat <= last_beat_q[r_tag_i]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_take |-> r_last_i == (r_beat == last_beat_q[r_tag_i]));

  // No write to a bank queue that is full
  for (genvar b = 0; b < NumBanks; b++) begin : g_queue_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni) wq_in_valid[b] |-> wq_in_ready[b]);
  end
`endif

endmodule

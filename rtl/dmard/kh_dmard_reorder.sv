// Read reorder RAM

module kh_dmard_reorder #(
    parameter int unsigned NumTags = 64,
    parameter int unsigned DoneDepth = 8,
    parameter int unsigned StreamW = 3,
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
    input logic [     StreamW-1:0] alloc_stream_i,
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
    output logic [ StreamW-1:0] err_stream_o,

    // Drain reads
    output logic [    NumBanks-1:0] rd_ok_o,
    input  logic                    rd_i,
    input  logic [    TagWidth-1:0] rd_tag_i,
    input  logic [BeatIdxWidth-1:0] rd_beat_i,
    output logic [   DataWidth-1:0] rd_data_o,

    output logic busy_o
);

  localparam int unsigned DoneCountWidth = $clog2(DoneDepth + 1);
  localparam int unsigned DonePtrWidth = $clog2(DoneDepth);

  typedef struct packed {
    logic [RowWidth-1:0]  row;
    logic [DataWidth-1:0] data;
  } wr_entry_t;

  typedef struct packed {
    logic [TagWidth-1:0]  tag;
    logic [DataWidth-1:0] data;
    logic                 err;
    logic                 last;
  } r_stage_t;

  // A finished burst waits here while a beat parked with its last one is unwritten
  typedef struct packed {
    logic [TagWidth-1:0] tag;
    logic                parked;
  } done_entry_t;

  logic                                            r_take;
  logic                                            r1_valid_q;
  r_stage_t                                        r1_q;
  logic        [  BeatIdxWidth-1:0]                beat_rdata;
  logic        [  BeatIdxWidth-1:0]                r1_beat;
  logic                                            fwd_valid_q;
  logic        [      TagWidth-1:0]                fwd_tag_q;
  logic        [  BeatIdxWidth-1:0]                fwd_beat_q;
  logic        [       NumTags-1:0]                started_q;
  logic        [       NumTags-1:0]                done_q;
  wr_entry_t                                       r1_entry;
  logic        [      NumBanks-1:0]                r1_here;
  logic                                            park_valid_q;
  logic        [               1:0]                park_bank_q;
  wr_entry_t                                       park_q;
  logic        [      NumBanks-1:0]                park_here;
  logic        [      NumBanks-1:0]                park_need;
  logic                                            park_load;
  logic                                            park_wr;
  logic        [      NumBanks-1:0]                bank_rd;
  logic        [      NumBanks-1:0]                bank_wr;
  logic        [      NumBanks-1:0]                bank_en;
  logic        [      NumBanks-1:0][ RowWidth-1:0] bank_addr;
  logic        [      NumBanks-1:0][DataWidth-1:0] bank_wdata;
  logic        [      NumBanks-1:0][DataWidth-1:0] bank_rdata;
  logic        [               1:0]                rd_bank_q;
  logic                                            err_rd_q;
  logic        [      TagWidth-1:0]                err_tag_q;
  logic        [       StreamW-1:0]                err_stream;
  done_entry_t [     DoneDepth-1:0]                done_ring_q;
  logic        [  DonePtrWidth-1:0]                done_wr_q;
  logic        [  DonePtrWidth-1:0]                done_rd_q;
  logic        [DoneCountWidth-1:0]                done_count_q;
  logic                                            done_push;
  logic                                            done_pop;
  done_entry_t                                     done_head;
  logic                                            done_head_clear;

  // Take R only while the done queue can take the beat now in R1 and this
  // one, so r_ready_o comes from flops. The banks never hold R back, because
  // a parked beat is always written in the next cycle.
  assign r_ready_o = ~clr_i & (done_count_q <= DoneCountWidth'(DoneDepth - 2));
  assign r_take = r_valid_i & r_ready_o;

  // Stage R1: register the beat while its beat count is read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
    end else if (clr_i) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= r_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take) begin
      r1_q.tag  <= r_tag_i;
      r1_q.data <= r_data_i;
      r1_q.err  <= r_err_i;
      r1_q.last <= r_last_i;
    end
  end

  kh_rf_1r1w #(
      .Width(BeatIdxWidth),
      .Depth(NumTags)
  ) u_beat_rf (
      .clk_i  (clk_i),
      .re_i   (r_take),
      .raddr_i(r_tag_i),
      .rdata_o(beat_rdata),
      .we_i   (r1_valid_q),
      .waddr_i(r1_q.tag),
      .wdata_i(r1_beat + 1'b1)
  );

  // Take the count of the write just made, else the entry once it is started
  always_comb begin
    if (fwd_valid_q && fwd_tag_q == r1_q.tag) begin
      r1_beat = fwd_beat_q;
    end else if (started_q[r1_q.tag]) begin
      r1_beat = beat_rdata;
    end else begin
      r1_beat = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= 1'b0;
      fwd_tag_q   <= '0;
      fwd_beat_q  <= '0;
    end else if (clr_i) begin
      fwd_valid_q <= 1'b0;
      fwd_tag_q   <= '0;
      fwd_beat_q  <= '0;
    end else begin
      fwd_valid_q <= r1_valid_q;
      if (r1_valid_q) begin
        fwd_tag_q  <= r1_q.tag;
        fwd_beat_q <= r1_beat + 1'b1;
      end
    end
  end

  // Mark tags that have taken a beat, and tags whose beats are all in the banks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
      done_q    <= '0;
    end else if (clr_i) begin
      started_q <= '0;
      done_q    <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (alloc_i && alloc_tag_i == TagWidth'(t)) begin
          started_q[t] <= 1'b0;
          done_q[t]    <= 1'b0;
        end else begin
          if (r1_valid_q && r1_q.tag == TagWidth'(t)) begin
            started_q[t] <= 1'b1;
          end
          if (done_pop && done_head.tag == TagWidth'(t)) begin
            done_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  assign done_o = done_q;

  // Look up the stream of a failed beat
  kh_rf_1r1w #(
      .Width(StreamW),
      .Depth(NumTags)
  ) u_stream_rf (
      .clk_i  (clk_i),
      .re_i   (r1_valid_q & r1_q.err),
      .raddr_i(r1_q.tag),
      .rdata_o(err_stream),
      .we_i   (alloc_i),
      .waddr_i(alloc_tag_i),
      .wdata_i(alloc_stream_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_rd_q <= 1'b0;
    end else if (clr_i) begin
      err_rd_q <= 1'b0;
    end else begin
      err_rd_q <= r1_valid_q & r1_q.err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r1_valid_q && r1_q.err) begin
      err_tag_q <= r1_q.tag;
    end
  end

  assign err_valid_o  = err_rd_q;
  assign err_tag_o    = err_tag_q;
  assign err_stream_o = err_stream;

  // Write each beat from R1, or park it for one cycle while the drain reads
  // its bank. A parked beat is always written in the next cycle and at most
  // one beat arrives per cycle, so one parking register serves all banks.
  assign r1_entry.row  = {r1_q.tag, r1_beat[BeatIdxWidth-1:2]};
  assign r1_entry.data = r1_q.data;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign r1_here[b]   = r1_valid_q & ~clr_i & (r1_beat[1:0] == 2'(b));
    assign park_here[b] = park_valid_q & (park_bank_q == 2'(b));

    // Keep the drain off a bank whose parked beat must be written
    assign rd_ok_o[b]   = ~park_here[b];
    assign bank_rd[b]   = rd_i & (rd_beat_i[1:0] == 2'(b));
    assign bank_wr[b]   = (park_here[b] | r1_here[b]) & ~bank_rd[b];
    assign park_need[b] = r1_here[b] & (park_here[b] | bank_rd[b]);
    assign bank_en[b]   = bank_rd[b] | bank_wr[b];

    // Write the parked beat ahead of the one in R1
    always_comb begin
      if (bank_rd[b]) begin
        bank_addr[b] = {rd_tag_i, rd_beat_i[BeatIdxWidth-1:2]};
      end else if (park_here[b]) begin
        bank_addr[b] = park_q.row;
      end else begin
        bank_addr[b] = r1_entry.row;
      end
    end

    assign bank_wdata[b] = park_here[b] ? park_q.data : r1_entry.data;

    kh_sram_sp #(
        .Width(DataWidth),
        .Depth(BankRows)
    ) u_bank (
        .clk_i  (clk_i),
        .en_i   (bank_en[b]),
        .we_i   (bank_wr[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // Park the beat in R1
  assign park_load = |park_need;
  assign park_wr   = |(park_here & ~bank_rd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q <= 1'b0;
    end else if (clr_i) begin
      park_valid_q <= 1'b0;
    end else begin
      park_valid_q <= park_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (park_load) begin
      park_bank_q <= r1_beat[1:0];
      park_q      <= r1_entry;
    end
  end

  // Done queue: the last beat of a burst notes whether a beat is parked
  // after its cycle, and the burst is done once that beat is written
  assign done_push = r1_valid_q & r1_q.last;
  assign done_head = done_ring_q[done_rd_q];
  assign done_head_clear = ~done_head.parked;
  assign done_pop = (done_count_q != '0) & done_head_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wr_q    <= '0;
      done_rd_q    <= '0;
      done_count_q <= '0;
    end else if (clr_i) begin
      done_wr_q    <= '0;
      done_rd_q    <= '0;
      done_count_q <= '0;
    end else begin
      if (done_push) begin
        done_wr_q <= done_wr_q + 1'b1;
      end
      if (done_pop) begin
        done_rd_q <= done_rd_q + 1'b1;
      end
      done_count_q <= done_count_q + DoneCountWidth'(done_push) - DoneCountWidth'(done_pop);
    end
  end

  // Clear the parked mark of every waiting burst as the parked beat is written
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < DoneDepth; e++) begin
      if (done_push && done_wr_q == DonePtrWidth'(e)) begin
        done_ring_q[e].tag <= r1_q.tag;
        done_ring_q[e].parked <= park_load;
      end else if (park_wr) begin
        done_ring_q[e].parked <= 1'b0;
      end
    end
  end

  // Return read data from the bank that was read
  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      rd_bank_q <= rd_beat_i[1:0];
    end
  end

  assign rd_data_o = bank_rdata[rd_bank_q];

  assign busy_o = r1_valid_q | park_valid_q | (done_count_q != '0) | err_rd_q;

`ifndef SYNTHESIS
  // Shadow of the last beat of each burst, for the checks only
  logic [NumTags-1:0][BeatIdxWidth-1:0] sva_last_beat_q;
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      sva_last_beat_q[alloc_tag_i] <= alloc_last_beat_i;
    end
  end

  // Drain reads only a free bank and a finished burst
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_i |-> rd_ok_o[rd_beat_i[1:0]] && done_q[rd_tag_i]);

  // Beats stay inside the burst and the last one carries RLAST
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    r1_valid_q |-> r1_beat <= sva_last_beat_q[r1_q.tag]);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    r1_valid_q |-> r1_q.last == (r1_beat == sva_last_beat_q[r1_q.tag]));

  // No beat of a burst in flight when its tag is given again
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i |-> !(r1_valid_q && r1_q.tag == alloc_tag_i));

  // A parked beat is written in the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) park_valid_q |-> park_wr);

  // No write to a full done queue
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_push |-> done_count_q < DoneCountWidth'(DoneDepth));

  // A released burst was never released before
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    done_pop |-> !done_q[done_head.tag]);
`endif

endmodule

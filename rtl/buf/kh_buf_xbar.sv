// Buffer bank crossbar

module kh_buf_xbar
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter int unsigned SideW = 16,
    parameter int unsigned RetDepth = 8,
    localparam int unsigned NumTgt = Cfg.banks + 1,
    localparam int unsigned BeatIdxW = $clog2(kh_pkg::BeatsPerSlot),
    localparam int unsigned CountW = $clog2(NumTgt + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Write ports, index 0 host side and 1 back end
    input  logic [1:0]               wr_valid_i,
    output logic [1:0]               wr_ready_o,
    input  logic [1:0]               wr_null_i,
    input  logic [1:0]               wr_meta_i,
    input  logic [1:0][   SlotW-1:0] wr_slot_i,
    input  logic [1:0][BeatIdxW-1:0] wr_beat_i,
    input  logic [1:0][   BeatW-1:0] wr_data_i,
    input  logic [1:0]               wr_evt_i,
    input  logic [1:0][   SideW-1:0] wr_side_i,
    output logic [1:0]               wr_gnt_evt_o,
    output logic [1:0][   SideW-1:0] wr_gnt_side_o,

    // Read ports, index 0 host side and 1 back end
    input  logic [1:0]               rd_valid_i,
    output logic [1:0]               rd_ready_o,
    input  logic [1:0]               rd_null_i,
    input  logic [1:0]               rd_meta_i,
    input  logic [1:0][   SlotW-1:0] rd_slot_i,
    input  logic [1:0][BeatIdxW-1:0] rd_beat_i,
    input  logic [1:0]               rd_evt_i,
    input  logic [1:0][   SideW-1:0] rd_side_i,
    output logic [1:0]               rd_gnt_evt_o,
    output logic [1:0][   SideW-1:0] rd_gnt_side_o,

    // Read returns
    output logic [1:0]            ret_valid_o,
    input  logic [1:0]            ret_ready_i,
    output logic [1:0][BeatW-1:0] ret_data_o,
    output logic [1:0][SideW-1:0] ret_side_o,

    // Activity
    output logic [CountW-1:0] bank_sel_o,
    output logic              meta_sel_o,
    output logic              busy_o
);

  localparam int unsigned NumPorts = 4;
  localparam int unsigned MetaTgt = Cfg.banks;
  localparam int unsigned TgtW = $clog2(NumTgt);
  localparam int unsigned BankW = $clog2(Cfg.banks);
  localparam int unsigned RowW = $clog2(Cfg.bank_rows);
  localparam int unsigned MetaRows = Cfg.slots * MetaBytesPerSlot / BeatBytes;
  localparam int unsigned MetaRowW = $clog2(MetaRows);
  localparam int unsigned AddrRowW = (RowW > MetaRowW) ? RowW : MetaRowW;
  localparam int unsigned CreditW = $clog2(RetDepth + 1);
  localparam int unsigned PortW = 2;
  localparam int unsigned WrDataDepth = 32;
  localparam int unsigned WrPtrW = $clog2(WrDataDepth);

  // Port numbering on the banks
  localparam int unsigned PortHostWr = 0;
  localparam int unsigned PortHostRd = 1;
  localparam int unsigned PortBackWr = 2;
  localparam int unsigned PortBackRd = 3;

  typedef struct packed {
    logic                null_req;
    logic                meta;
    logic [SlotW-1:0]    slot;
    logic [BeatIdxW-1:0] beat;
    logic                evt;
    logic [SideW-1:0]    side;
  } wreq_t;

  typedef struct packed {
    logic                null_req;
    logic                meta;
    logic [SlotW-1:0]    slot;
    logic [BeatIdxW-1:0] beat;
    logic                evt;
    logic [SideW-1:0]    side;
  } rreq_t;

  // Beat b of slot s is in bank b mod banks at row s * 128 / banks + b / banks.
  // Metadata half h of slot s is at row {s, h} of the metadata target.
  function automatic logic [TgtW-1:0] target_of(logic meta, logic [BeatIdxW-1:0] beat);
    return meta ? TgtW'(MetaTgt) : TgtW'(beat & BeatIdxW'(Cfg.banks - 1));
  endfunction

  function automatic logic [AddrRowW-1:0] row_of(logic meta, logic [SlotW-1:0] slot,
                                                 logic [BeatIdxW-1:0] beat);
    logic [AddrRowW-1:0] slot_part;
    slot_part = AddrRowW'(slot & SlotW'(Cfg.slots - 1));
    if (meta) begin
      return (slot_part << 1) | AddrRowW'(beat[0]);
    end
    return (slot_part << (BeatIdxW - BankW)) | AddrRowW'(beat >> BankW);
  endfunction

  typedef struct packed {
    logic [BeatW-1:0] data;
    logic [SideW-1:0] side;
  } ret_t;

  // --------------------------------------------------------------------------
  // Request queues
  // --------------------------------------------------------------------------

  wreq_t [1:0] wr_in;
  wreq_t [1:0] wr_head;
  logic [1:0] wr_head_valid;
  logic [1:0] wr_pop;
  logic [1:0] wr_fifo_ready;
  rreq_t [1:0] rd_in;
  rreq_t [1:0] rd_head;
  logic [1:0] rd_head_valid;
  logic [1:0] rd_pop;
  logic [1:0] rd_fifo_ready;
  logic [1:0] rd_push;

  logic [1:0][CreditW-1:0] credit_q;
  logic [1:0] ret_pop;

  for (genvar i = 0; i < 2; i++) begin : g_queue
    assign wr_in[i] = '{
            null_req: wr_null_i[i],
            meta: wr_meta_i[i],
            slot: wr_slot_i[i],
            beat: wr_beat_i[i],
            evt: wr_evt_i[i],
            side: wr_side_i[i]
        };
    assign rd_in[i] = '{
            null_req: rd_null_i[i],
            meta: rd_meta_i[i],
            slot: rd_slot_i[i],
            beat: rd_beat_i[i],
            evt: rd_evt_i[i],
            side: rd_side_i[i]
        };

    kh_fifo #(
        .T    (wreq_t),
        .Depth(Cfg.port_queue)
    ) u_wr_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (clr_i),
        .in_valid_i (wr_valid_i[i]),
        .in_ready_o (wr_fifo_ready[i]),
        .in_data_i  (wr_in[i]),
        .out_valid_o(wr_head_valid[i]),
        .out_ready_i(wr_pop[i]),
        .out_data_o (wr_head[i]),
        .count_o    ()
    );

    kh_fifo #(
        .T    (rreq_t),
        .Depth(Cfg.port_queue)
    ) u_rd_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (clr_i),
        .in_valid_i (rd_push[i]),
        .in_ready_o (rd_fifo_ready[i]),
        .in_data_i  (rd_in[i]),
        .out_valid_o(rd_head_valid[i]),
        .out_ready_i(rd_pop[i]),
        .out_data_o (rd_head[i]),
        .count_o    ()
    );

    // Reserve return space when a read enters its queue
    assign wr_ready_o[i] = wr_fifo_ready[i];
    assign rd_ready_o[i] = rd_fifo_ready[i] && (credit_q[i] != '0);
    assign rd_push[i] = rd_valid_i[i] && rd_ready_o[i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[i] <= CreditW'(RetDepth);
      end else if (clr_i) begin
        credit_q[i] <= CreditW'(RetDepth);
      end else if (rd_push[i] != ret_pop[i]) begin
        credit_q[i] <= rd_push[i] ? credit_q[i] - 1'b1 : credit_q[i] + 1'b1;
      end
    end
  end

  // Keep write data in a register file beside each write queue. The head's
  // data is read at its grant and reaches the bank in the next cycle. The
  // file is the smallest macro, so its ring is deeper than the queue.
  logic [1:0][WrPtrW-1:0] wr_wptr_q;
  logic [1:0][WrPtrW-1:0] wr_rptr_q;
  logic [1:0][BeatW-1:0] wr_rdata;
  logic [1:0] wr_push;
  logic [1:0] wr_gnt;

  for (genvar i = 0; i < 2; i++) begin : g_wr_data
    assign wr_push[i] = wr_valid_i[i] && wr_ready_o[i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_wptr_q[i] <= '0;
        wr_rptr_q[i] <= '0;
      end else if (clr_i) begin
        wr_wptr_q[i] <= '0;
        wr_rptr_q[i] <= '0;
      end else begin
        if (wr_push[i]) begin
          wr_wptr_q[i] <= wr_wptr_q[i] + 1'b1;
        end
        if (wr_pop[i]) begin
          wr_rptr_q[i] <= wr_rptr_q[i] + 1'b1;
        end
      end
    end

    kh_rf_1r1w #(
        .Width(BeatW),
        .Depth(WrDataDepth)
    ) u_wr_data (
        .clk_i  (clk_i),
        .re_i   (wr_gnt[i]),
        .raddr_i(wr_rptr_q[i]),
        .rdata_o(wr_rdata[i]),
        .we_i   (wr_push[i]),
        .waddr_i(wr_wptr_q[i]),
        .wdata_i(wr_data_i[i])
    );
  end

  // --------------------------------------------------------------------------
  // Bank arbitration
  // --------------------------------------------------------------------------

  logic [NumPorts-1:0] head_valid;
  logic [NumPorts-1:0] head_null;
  logic [NumPorts-1:0][TgtW-1:0] head_tgt;
  logic [NumPorts-1:0][AddrRowW-1:0] head_row;
  logic [NumTgt-1:0][NumPorts-1:0] tgt_req;
  logic [NumTgt-1:0][NumPorts-1:0] tgt_gnt;
  logic [NumTgt-1:0][PortW-1:0] tgt_gnt_idx;
  logic [NumPorts-1:0] port_gnt;

  assign head_valid = {rd_head_valid[1], wr_head_valid[1], rd_head_valid[0], wr_head_valid[0]};
  assign head_null = {
    rd_head[1].null_req, wr_head[1].null_req, rd_head[0].null_req, wr_head[0].null_req
  };
  assign head_tgt = {
    target_of(rd_head[1].meta, rd_head[1].beat),
    target_of(wr_head[1].meta, wr_head[1].beat),
    target_of(rd_head[0].meta, rd_head[0].beat),
    target_of(wr_head[0].meta, wr_head[0].beat)
  };
  assign head_row = {
    row_of(rd_head[1].meta, rd_head[1].slot, rd_head[1].beat),
    row_of(wr_head[1].meta, wr_head[1].slot, wr_head[1].beat),
    row_of(rd_head[0].meta, rd_head[0].slot, rd_head[0].beat),
    row_of(wr_head[0].meta, wr_head[0].slot, wr_head[0].beat)
  };

  for (genvar t = 0; t < NumTgt; t++) begin : g_arb
    for (genvar p = 0; p < NumPorts; p++) begin : g_req
      assign tgt_req[t][p] = head_valid[p] && !head_null[p] && (head_tgt[p] == TgtW'(t));
    end

    kh_rr_arb #(
        .N(NumPorts)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (tgt_req[t]),
        .gnt_o    (tgt_gnt[t]),
        .gnt_idx_o(tgt_gnt_idx[t]),
        .advance_i(1'b1)
    );
  end

  // Pop a head that won its bank or needs none
  always_comb begin
    port_gnt = '0;
    for (int unsigned t = 0; t < NumTgt; t++) begin
      port_gnt |= tgt_gnt[t];
    end
  end

  assign wr_gnt[0] = port_gnt[PortHostWr];
  assign wr_gnt[1] = port_gnt[PortBackWr];
  assign wr_pop[0] = wr_head_valid[0] && (wr_head[0].null_req || port_gnt[PortHostWr]);
  assign rd_pop[0] = rd_head_valid[0] && (rd_head[0].null_req || port_gnt[PortHostRd]);
  assign wr_pop[1] = wr_head_valid[1] && (wr_head[1].null_req || port_gnt[PortBackWr]);
  assign rd_pop[1] = rd_head_valid[1] && (rd_head[1].null_req || port_gnt[PortBackRd]);

  // Report granted requests that carry an event
  for (genvar i = 0; i < 2; i++) begin : g_gnt_evt
    assign wr_gnt_evt_o[i]  = wr_pop[i] && wr_head[i].evt;
    assign wr_gnt_side_o[i] = wr_head[i].side;
    assign rd_gnt_evt_o[i]  = rd_pop[i] && rd_head[i].evt;
    assign rd_gnt_side_o[i] = rd_head[i].side;
  end

  // --------------------------------------------------------------------------
  // Bank stage
  // --------------------------------------------------------------------------

  // A port wins at most one bank per cycle, so its row is registered once per
  // port, its write data comes from its register file, and each bank only
  // records which port it took.
  logic [NumPorts-1:0][AddrRowW-1:0] port_row_q;
  logic [NumTgt-1:0] bank_en_q;
  logic [NumTgt-1:0][PortW-1:0] bank_port_q;
  logic [NumTgt-1:0][BeatW-1:0] bank_rdata;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_reg
    always_ff @(posedge clk_i) begin
      if (port_gnt[p]) begin
        port_row_q[p] <= head_row[p];
      end
    end
  end

  for (genvar t = 0; t < NumTgt; t++) begin : g_bank
    logic granted;
    logic bank_we;
    logic [AddrRowW-1:0] bank_row;
    logic [BeatW-1:0] bank_wdata;

    assign granted = |tgt_req[t];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_en_q[t] <= 1'b0;
      end else if (clr_i) begin
        bank_en_q[t] <= 1'b0;
      end else begin
        bank_en_q[t] <= granted;
      end
    end

    // Record the granted port
    always_ff @(posedge clk_i) begin
      if (granted) begin
        bank_port_q[t] <= tgt_gnt_idx[t];
      end
    end

    // Steer the port registers to the RAM
    assign bank_we = !bank_port_q[t][0];
    assign bank_row = port_row_q[bank_port_q[t]];
    assign bank_wdata = bank_port_q[t][1] ? wr_rdata[1] : wr_rdata[0];

    if (t == MetaTgt && Cfg.pi_en) begin : g_meta_ram
      kh_sram_sp #(
          .Width(BeatW),
          .Depth(MetaRows)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (bank_en_q[t]),
          .we_i   (bank_we),
          .addr_i (bank_row[MetaRowW-1:0]),
          .wdata_i(bank_wdata),
          .rdata_o(bank_rdata[t])
      );

      // Leave the upper row bits of a deeper data bank unused
      if (AddrRowW > MetaRowW) begin : g_unused_row
        logic unused_row;
        assign unused_row = ^bank_row[AddrRowW-1:MetaRowW];
      end
    end else if (t == MetaTgt) begin : g_no_meta_ram
      // Without PI no port addresses the metadata target
      assign bank_rdata[t] = '0;

      logic unused_meta;
      assign unused_meta = ^{bank_we, bank_row, bank_wdata};
    end else begin : g_data_ram
      kh_sram_sp #(
          .Width(BeatW),
          .Depth(Cfg.bank_rows)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (bank_en_q[t]),
          .we_i   (bank_we),
          .addr_i (bank_row[RowW-1:0]),
          .wdata_i(bank_wdata),
          .rdata_o(bank_rdata[t])
      );

      // Leave the upper row bits of a deeper metadata target unused
      if (AddrRowW > RowW) begin : g_unused_row
        logic unused_row;
        assign unused_row = ^bank_row[AddrRowW-1:RowW];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Return path
  // --------------------------------------------------------------------------

  // The RAM output feeds only the port mux and the return FIFO input, so the
  // FIFO register closes the path.
  logic [1:0] stage1_valid_q;
  logic [1:0] stage1_null_q;
  logic [1:0][TgtW-1:0] stage1_tgt_q;
  logic [1:0][SideW-1:0] stage1_side_q;
  logic [1:0] stage2_valid_q;
  logic [1:0] stage2_null_q;
  logic [1:0][TgtW-1:0] stage2_tgt_q;
  logic [1:0][SideW-1:0] stage2_side_q;
  ret_t [1:0] ret_in;
  ret_t [1:0] ret_out;
  logic [1:0] ret_queue_busy;

  for (genvar i = 0; i < 2; i++) begin : g_ret
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage1_valid_q[i] <= 1'b0;
        stage2_valid_q[i] <= 1'b0;
      end else if (clr_i) begin
        stage1_valid_q[i] <= 1'b0;
        stage2_valid_q[i] <= 1'b0;
      end else begin
        stage1_valid_q[i] <= rd_pop[i];
        stage2_valid_q[i] <= stage1_valid_q[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_pop[i]) begin
        stage1_null_q[i] <= rd_head[i].null_req;
        stage1_tgt_q[i]  <= target_of(rd_head[i].meta, rd_head[i].beat);
        stage1_side_q[i] <= rd_head[i].side;
      end
    end

    always_ff @(posedge clk_i) begin
      if (stage1_valid_q[i]) begin
        stage2_null_q[i] <= stage1_null_q[i];
        stage2_tgt_q[i]  <= stage1_tgt_q[i];
        stage2_side_q[i] <= stage1_side_q[i];
      end
    end

    // Select the bank that served this port
    assign ret_in[i].data = stage2_null_q[i] ? '0 : bank_rdata[stage2_tgt_q[i]];
    assign ret_in[i].side = stage2_side_q[i];

    kh_buf_retq #(
        .Width($bits(ret_t)),
        .Depth(RetDepth)
    ) u_ret_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (clr_i),
        .in_valid_i (stage2_valid_q[i]),
        .in_data_i  (ret_in[i]),
        .out_valid_o(ret_valid_o[i]),
        .out_ready_i(ret_ready_i[i]),
        .out_data_o (ret_out[i]),
        .busy_o     (ret_queue_busy[i])
    );

    assign ret_pop[i] = ret_valid_o[i] && ret_ready_i[i];
    assign ret_data_o[i] = ret_out[i].data;
    assign ret_side_o[i] = ret_out[i].side;
  end

  // --------------------------------------------------------------------------
  // Activity and busy
  // --------------------------------------------------------------------------

  always_comb begin
    bank_sel_o = '0;
    for (int unsigned t = 0; t < Cfg.banks; t++) begin
      bank_sel_o += CountW'(bank_en_q[t]);
    end
  end

  assign meta_sel_o = bank_en_q[MetaTgt];

  assign busy_o = (|wr_head_valid) || (|rd_head_valid) || (|bank_en_q) || (|stage1_valid_q) ||
      (|stage2_valid_q) || (|ret_queue_busy);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reserved space is always there when data returns
  for (genvar i = 0; i < 2; i++) begin : g_ret_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q[i] <= CreditW'(RetDepth));

    // Requests carry a target in range, and the metadata target only with PI
    if (!Cfg.pi_en) begin : g_no_meta_asrt
      assert property (@(posedge clk_i) disable iff (!rst_ni) !bank_en_q[MetaTgt])
      else $error("metadata access in a build without PI");
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i[i] && !rd_null_i[i] |-> 32'(rd_slot_i[i]) < Cfg.slots);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_i[i] && !wr_null_i[i] |-> 32'(wr_slot_i[i]) < Cfg.slots);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i[i] && !rd_null_i[i] && rd_meta_i[i] |-> rd_beat_i[i] < BeatIdxW'(2));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_i[i] && !wr_null_i[i] && wr_meta_i[i] |-> wr_beat_i[i] < BeatIdxW'(2));

    // Input handshakes
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      wr_valid_i[i] && !wr_ready_o[i] |=> wr_valid_i[i] && $stable(
        wr_in[i]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      rd_valid_i[i] && !rd_ready_o[i] |=> rd_valid_i[i] && $stable(
        rd_in[i]
    ));
  end

  // One port per bank per cycle
  for (genvar t = 0; t < NumTgt; t++) begin : g_bank_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(tgt_gnt[t]));
  end

  // A port wins at most one bank
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_asrt
    logic [NumTgt-1:0] won;
    for (genvar t = 0; t < NumTgt; t++) begin : g_won
      assign won[t] = tgt_gnt[t][p];
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(won));
  end
`endif

  // Bank count and rows follow the configuration
  if (Cfg.banks < 4 || Cfg.banks > 128 || (Cfg.banks & (Cfg.banks - 1)) != 0) begin : g_banks_check
    $error("kh_buf_xbar: banks must be a power of two from 4 to 128, not %0d", Cfg.banks);
  end
  if (Cfg.banks * Cfg.bank_rows != Cfg.slots * BeatsPerSlot) begin : g_rows_check
    $error(
        "kh_buf_xbar: %0d banks of %0d rows do not hold %0d slots",
        Cfg.banks,
        Cfg.bank_rows,
        Cfg.slots
    );
  end
  if (Cfg.port_queue > WrDataDepth) begin : g_wr_depth_check
    $error("kh_buf_xbar: write queue of %0d beyond the data file", Cfg.port_queue);
  end
  if ((Cfg.slots & (Cfg.slots - 1)) != 0 || Cfg.slots > MaxSlots) begin : g_slots_check
    $error("kh_buf_xbar: slots must be a power of two up to %0d, not %0d", MaxSlots, Cfg.slots);
  end

endmodule

// kh_buf unit testbench

module tb_kh_buf;
  import kh_pkg::*;

  localparam kh_cfg_t Cfg = kh_pkg::KhCfg;
  localparam int unsigned Slots = Cfg.slots;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned RdOpenCap = Cfg.rd_slot_cap - Cfg.walker_reserve;
  localparam int unsigned FwBeatCycles = 32;
  // Slots per group in the streaming parts, sized to fit the layout size too
  localparam int BoundSlots = (Slots >= 32) ? 8 : (int'(Slots) - 2) / 2;
  localparam int RateSlots = (Slots >= 80) ? 16 : (int'(Slots) - 4) / 4;

  // Window registers
  localparam logic [11:0] RegEpoch = 12'h000;
  localparam logic [11:0] RegSlotOp = 12'h004;
  localparam logic [11:0] RegBeatOp = 12'h008;
  localparam logic [11:0] RegOpStatus = 12'h00c;
  localparam logic [11:0] RegClassCount = 12'h010;
  localparam logic [11:0] RegErrStatus = 12'h014;
  localparam logic [11:0] RegCntCtrl = 12'h01c;
  localparam logic [11:0] RegBankSel = 12'h020;
  localparam logic [11:0] RegMetaSel = 12'h024;
  localparam logic [11:0] RegPayloadWr = 12'h028;
  localparam logic [11:0] RegPayloadRd = 12'h02c;
  localparam logic [11:0] RegStageBase = 12'h040;
  localparam logic [11:0] RegSlotStateBase = 12'h200;

  // Slot states as the window reports them
  localparam int StFree = 0;
  localparam int StHostFill = 1;
  localparam int StMedia = 2;
  localparam int StReady = 3;
  localparam int StFw = 5;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic clr_i = 1'b0;
  always #1 clk_i = ~clk_i;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------

  logic busy;
  kh_pm_ctl_t pm_ctl;
  logic [Cfg.num_tags-1:0] cancel;
  kh_beat_t p0_beat;
  logic p0_valid;
  logic p0_ready;
  kh_slot_fill_t fill;
  logic fill_valid;
  logic fill_ready;
  logic fw_hold;
  kh_chunk_rd_t chunk_rd;
  logic chunk_rd_valid;
  logic chunk_rd_ready;
  kh_beat_t p1_beat;
  logic p1_valid;
  logic p1_ready;
  kh_slot_req_t slot_req;
  logic slot_req_valid;
  logic slot_req_ready;
  kh_slot_rsp_t slot_rsp;
  logic slot_rsp_valid;
  logic slot_rsp_ready;
  bs_req_t bs_req;
  bs_rsp_t bs_rsp;
  kh_evt_t evt;
  logic evt_valid;
  logic evt_ready;
  kh_rb_req_t rb_req;
  kh_rb_rsp_t rb_rsp;
  logic irq;

  kh_buf #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
      .busy_o          (busy),
      .pm_ctl_i        (pm_ctl),
      .cancel_i        (cancel),
      .wr_beat_i       (p0_beat),
      .wr_beat_valid_i (p0_valid),
      .wr_beat_ready_o (p0_ready),
      .fill_o          (fill),
      .fill_valid_o    (fill_valid),
      .fill_ready_i    (fill_ready),
      .fw_hold_o       (fw_hold),
      .chunk_rd_i      (chunk_rd),
      .chunk_rd_valid_i(chunk_rd_valid),
      .chunk_rd_ready_o(chunk_rd_ready),
      .rd_beat_o       (p1_beat),
      .rd_beat_valid_o (p1_valid),
      .rd_beat_ready_i (p1_ready),
      .slot_req_i      (slot_req),
      .slot_req_valid_i(slot_req_valid),
      .slot_req_ready_o(slot_req_ready),
      .slot_rsp_o      (slot_rsp),
      .slot_rsp_valid_o(slot_rsp_valid),
      .slot_rsp_ready_i(slot_rsp_ready),
      .bs_req_i        (bs_req),
      .bs_rsp_o        (bs_rsp),
      .evt_o           (evt),
      .evt_valid_o     (evt_valid),
      .evt_ready_i     (evt_ready),
      .rb_req_i        (rb_req),
      .rb_rsp_o        (rb_rsp),
      .irq_o           (irq)
  );

  // --------------------------------------------------------------------------
  // Reference model of the buffer
  // --------------------------------------------------------------------------

  typedef enum int {
    MFree,
    MWrMedia,
    MRdMedia,
    MRdReady,
    MFw
  } mstate_e;

  mstate_e m_state[Slots];
  int m_owner[Slots];
  int m_beats[Slots];
  int m_rows[Slots];
  logic [BeatW-1:0] m_data[int];
  logic [BeatW-1:0] m_meta[int];
  int m_rd_count;
  int m_wr_count;
  int m_fw_count;

  // Counts of bank accesses the testbench caused
  longint exp_bank_sel;
  longint exp_meta_sel;
  longint exp_payload_wr;
  longint exp_payload_rd;

  function automatic void model_reset();
    for (int s = 0; s < Slots; s++) m_state[s] = MFree;
    m_rd_count = 0;
    m_wr_count = 0;
    m_fw_count = 0;
  endfunction

  // A slot handed out by the DUT must be free in the model
  function automatic void model_take(int slot, mstate_e st, string who);
    if (slot < 0 || slot >= Slots) $fatal(1, "%s: slot %0d out of range", who, slot);
    if (m_state[slot] != MFree)
      $fatal(1, "%s: slot %0d handed out while held in state %s", who, slot, m_state[slot].name());
    m_state[slot] = st;
    if (st == MWrMedia) m_wr_count++;
    if (st == MRdMedia) m_rd_count++;
    if (st == MFw) m_fw_count++;
  endfunction

  function automatic void model_free(int slot);
    if (m_state[slot] == MWrMedia) m_wr_count--;
    if (m_state[slot] == MRdMedia || m_state[slot] == MRdReady) m_rd_count--;
    if (m_state[slot] == MFw) m_fw_count--;
    m_state[slot] = MFree;
  endfunction

  function automatic logic [BeatW-1:0] rand_beat();
    logic [BeatW-1:0] v;
    for (int i = 0; i < BeatW / 32; i++) v[32*i+:32] = $urandom();
    return v;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle counter and watchdog
  // --------------------------------------------------------------------------

  longint cycle;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // --------------------------------------------------------------------------
  // Backpressure on every output
  // --------------------------------------------------------------------------

  int fill_ready_pct = 100;
  bit no_gaps;
  int p1_ready_pct = 100;
  int rsp_ready_pct = 100;
  int evt_ready_pct = 100;
  int r_ready_pct = 100;
  int b_ready_pct = 100;

  always @(negedge clk_i) begin
    fill_ready <= ($urandom_range(99) < fill_ready_pct);
    p1_ready <= ($urandom_range(99) < p1_ready_pct);
    slot_rsp_ready <= ($urandom_range(99) < rsp_ready_pct);
    evt_ready <= ($urandom_range(99) < evt_ready_pct);
    bs_req.r_ready <= ($urandom_range(99) < r_ready_pct);
    bs_req.b_ready <= ($urandom_range(99) < b_ready_pct);
  end

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------

  typedef struct {
    int tag;
    int chunk;
    bit last_chunk;
    logic [BeatW-1:0] data[$];
    logic [BeatW-1:0] meta[$];
  } wr_chunk_t;

  typedef struct {
    logic [BsIdW-1:0] id;
    logic [BeatW-1:0] data;
    logic [1:0] resp;
    bit last;
    int slot;
  } r_exp_t;

  typedef struct {
    logic [BsIdW-1:0] id;
    logic [1:0] resp;
  } b_exp_t;

  wr_chunk_t fill_exp[$];
  kh_beat_t p1_exp[$];
  r_exp_t r_exp[$];
  b_exp_t b_exp[$];
  int wmedia_q[$];
  int rmedia_q[$];
  int ready_q[$];
  int rsp_slots[$];
  kh_evt_t evt_seen[$];
  int fills_seen;
  int p1_beats_seen;
  int r_beats_seen;
  int b_seen;
  int slverr_seen;
  bit check_banks;

  // Filled write slots
  always @(posedge clk_i) begin
    if (rst_ni && !clr_i && fill_valid && fill_ready) begin
      wr_chunk_t e;
      if (fill_exp.size() == 0) $fatal(1, "fill for tag %0d without a chunk", fill.tag);
      e = fill_exp.pop_front();
      if (fill.tag != TagW'(e.tag) || fill.chunk != ChunkW'(e.chunk) ||
          fill.last_chunk != e.last_chunk)
        $fatal(
            1,
            "fill mismatch: got tag %0d chunk %0d, expected tag %0d chunk %0d",
            fill.tag,
            fill.chunk,
            e.tag,
            e.chunk
        );
      model_take(int'(fill.slot), MWrMedia, "fill");
      foreach (e.data[k]) m_data[int'(fill.slot)*128+k] = e.data[k];
      foreach (e.meta[k]) m_meta[int'(fill.slot)*2+k] = e.meta[k];
      m_beats[int'(fill.slot)] = e.data.size();
      m_rows[int'(fill.slot)]  = e.meta.size();
      m_owner[int'(fill.slot)] = e.tag;
      if (check_banks) check_slot_banks(int'(fill.slot), e.data.size());
      wmedia_q.push_back(int'(fill.slot));
      fills_seen++;
    end
  end

  always @(posedge clk_i) begin
    if ($test$plusargs("debug") && rst_ni && p0_valid)
      $display(
          "[%0d] p0 valid kind %0d last %0d ready %0d in_chunk %0d",
          cycle,
          p0_beat.kind,
          p0_beat.last,
          p0_ready,
          dut.u_wport.in_chunk_q
      );
  end

  // Port 1 stream
  always @(posedge clk_i) begin
    if (rst_ni && !clr_i && p1_valid && p1_ready) begin
      kh_beat_t e;
      if (p1_exp.size() == 0) $fatal(1, "port 1 beat without a chunk request");
      e = p1_exp.pop_front();
      if (p1_beat.kind != e.kind || p1_beat.last != e.last || p1_beat.bytes != e.bytes)
        $fatal(
            1,
            "port 1 beat framing: got kind %0d last %0d bytes %0d, expected %0d %0d %0d",
            p1_beat.kind,
            p1_beat.last,
            p1_beat.bytes,
            e.kind,
            e.last,
            e.bytes
        );
      if (p1_beat.data != e.data) $fatal(1, "port 1 beat data mismatch (kind %0d)", e.kind);
      p1_beats_seen++;
    end
  end

  // Back-end R and B
  always @(posedge clk_i) begin
    if (rst_ni && !clr_i && bs_rsp.r_valid && bs_req.r_ready) begin
      r_exp_t e;
      if (r_exp.size() == 0) $fatal(1, "R beat without a read burst");
      e = r_exp.pop_front();
      if (bs_rsp.r.id != e.id || bs_rsp.r.resp != e.resp || bs_rsp.r.last != e.last)
        $fatal(
            1,
            "R framing: got id %0d resp %0d last %0d, expected %0d %0d %0d (slot %0d %s)",
            bs_rsp.r.id,
            bs_rsp.r.resp,
            bs_rsp.r.last,
            e.id,
            e.resp,
            e.last,
            e.slot,
            m_state[e.slot].name()
        );
      if (e.resp == AxiRespOkay && bs_rsp.r.data != e.data) $fatal(1, "R data mismatch");
      if (e.resp == AxiRespSlvErr && e.last) slverr_seen++;
      r_beats_seen++;
    end
    if (rst_ni && !clr_i && bs_rsp.b_valid && bs_req.b_ready) begin
      b_exp_t e;
      if (b_exp.size() == 0) $fatal(1, "B without a write burst");
      e = b_exp.pop_front();
      if (bs_rsp.b.id != e.id || bs_rsp.b.resp != e.resp)
        $fatal(
            1,
            "B mismatch: got id %0d resp %0d, expected %0d %0d",
            bs_rsp.b.id,
            bs_rsp.b.resp,
            e.id,
            e.resp
        );
      if (e.resp == AxiRespSlvErr) slverr_seen++;
      b_seen++;
    end
  end

  // Slot answers and events
  always @(posedge clk_i) begin
    if (rst_ni && !clr_i && slot_rsp_valid && slot_rsp_ready)
      rsp_slots.push_back(int'(slot_rsp.slot));
    if (rst_ni && !clr_i && evt_valid && evt_ready) evt_seen.push_back(evt);
  end

  // Error order: count the events taken before each cycle, and note that
  // count at every answer to a set-ready or free
  int evt_taken_n;
  int media_ack_evts[$];
  kh_chunk_hdr_t p0_hdr;

  assign p0_hdr = kh_chunk_hdr_t'(p0_beat.data[$bits(kh_chunk_hdr_t)-1:0]);

  always @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      evt_taken_n <= 0;
    end else begin
      if (slot_req_valid && slot_req_ready && slot_req.op != SlotAllocRead)
        media_ack_evts.push_back(evt_taken_n);
      if (evt_valid && evt_ready) evt_taken_n <= evt_taken_n + 1;
      // The hold is up in every cycle that offers a firmware chunk header
      if (p0_valid && p0_beat.kind == BeatHdr && p0_hdr.fw_slot && !fw_hold)
        $fatal(1, "firmware chunk header offered without the hold");
    end
  end

  // Fixed read latency: a granted read reaches its return FIFO two cycles later
  for (genvar i = 0; i < 2; i++) begin : g_lat
    logic [2:0] pop_hist;
    logic [2:0] clr_hist;
    always @(posedge clk_i) begin
      pop_hist <= {pop_hist[1:0], dut.u_xbar.rd_pop[i]};
      clr_hist <= {clr_hist[1:0], clr_i || !rst_ni};
      if (rst_ni && !clr_i && !clr_i && clr_hist == '0 && pop_hist[1] && !dut.u_xbar.stage2_valid_q[i])
        $fatal(1, "read port %0d: return not at the fixed latency", i);
    end
  end

  // Firmware allocations that meet a stale candidate, by what took the slot
  // in the cycle before: another allocation or the slot held for port 0
  int   fw_stale_alloc;
  int   fw_stale_held;
  logic alloc_taken_q;
  logic held_taken_q;

  always @(posedge clk_i) begin
    alloc_taken_q <= rst_ni && dut.u_alloc.do_alloc;
    held_taken_q  <= rst_ni && dut.u_alloc.resv_take;
    if (rst_ni && dut.u_alloc.e_op && dut.u_alloc.e_code_q == 4'd2 && dut.u_alloc.cand_valid_q &&
        !dut.u_alloc.cand_ok) begin
      if (alloc_taken_q) fw_stale_alloc++;
      if (held_taken_q) fw_stale_held++;
    end
  end

  // Read allocations that the stream of test_fw_alloc_starve has handed in
  bit starve_on;
  int starve_taken;

  always @(posedge clk_i) begin
    if (!rst_ni || !starve_on) begin
      starve_taken <= 0;
    end else if (slot_req_valid && slot_req_ready && slot_req.op == SlotAllocRead) begin
      starve_taken <= starve_taken + 1;
    end
  end

  // Flip each handshake input of the back-end port alone halfway between
  // clock edges, and check that no ready or valid output follows it
  localparam int AxiInputs = 5;
  bit axi_probe;
  int axi_probes;
  int axi_w_probes;

  function automatic logic [4:0] axi_outputs();
    return {bs_rsp.aw_ready, bs_rsp.w_ready, bs_rsp.b_valid, bs_rsp.ar_ready, bs_rsp.r_valid};
  endfunction

  function automatic void axi_flip(int k);
    case (k)
      0: bs_req.aw_valid = !bs_req.aw_valid;
      1: bs_req.w_valid = !bs_req.w_valid;
      2: bs_req.b_ready = !bs_req.b_ready;
      3: bs_req.ar_valid = !bs_req.ar_valid;
      default: bs_req.r_ready = !bs_req.r_ready;
    endcase
  endfunction

  always @(posedge clk_i) begin
    if (axi_probe && rst_ni && !clr_i) begin
      bit w_open;
      #0.5;
      w_open = dut.u_axi.aw_valid && !dut.u_axi.aw_head.bad &&
          dut.u_axi.be_write_ok_i[dut.u_axi.w_slot[$clog2(Slots)-1:0]];
      for (int k = 0; k < AxiInputs; k++) begin
        logic [4:0] settled;
        logic [4:0] flipped;
        settled = axi_outputs();
        axi_flip(k);
        #0.001;
        flipped = axi_outputs();
        axi_flip(k);
        #0.001;
        if (flipped != settled)
          $fatal(
              1,
              "back-end input %0d flipped alone moved {aw, w, b, ar, r} handshakes %05b to %05b",
              k,
              settled,
              flipped
          );
      end
      axi_probes++;
      if (w_open) axi_w_probes++;
    end
  end

  // Bank mapping: beat b of slot s sits in bank b mod banks, row s * 128 / banks + b / banks
  localparam int unsigned Banks = Cfg.banks;
  localparam int unsigned RowsPerSlot = BeatsPerSlot / Banks;

  int peek_row;
  logic [BeatW-1:0] peek_word[Banks];

  for (genvar t = 0; t < Banks; t++) begin : g_peek
    assign peek_word[t] = dut.u_xbar.g_bank[t].g_data_ram.u_ram.g_flops.mem_q[peek_row];
  end

  // The row is set and read back 1 ps later, well inside a clock phase, so
  // every check of a slot sees the banks of one cycle
  task automatic check_slot_banks(int slot, int beats);
    fork
      begin
        repeat (4) @(posedge clk_i);
        for (int b = 0; b < beats; b++) begin
          int bank;
          int row;
          bank = b % Banks;
          row = slot * RowsPerSlot + b / Banks;
          peek_row = row;
          #0.001;
          if (peek_word[bank] !== m_data[slot*128+b])
            $fatal(1, "bank map: slot %0d beat %0d not in bank %0d row %0d", slot, b, bank, row);
        end
      end
    join_none
  endtask

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------

  semaphore sem_slot_req;
  semaphore sem_aw;
  semaphore sem_ar;
  semaphore sem_rb;
  semaphore sem_chunk_rd;

  function automatic kh_chunk_hdr_t make_hdr(int tag, int chunk, int data_bytes, bit ms8, bit lb4k,
                                             int slot, bit fw, bit drop);
    kh_chunk_hdr_t h;
    h = '0;
    h.tag = TagW'(tag);
    h.chunk = ChunkW'(chunk);
    h.last_chunk = 1'b1;
    h.slot = SlotW'(slot);
    h.fw_slot = fw;
    h.data_bytes = ChunkBytesW'(data_bytes);
    h.host_bytes = ChunkBytesW'(data_bytes);
    h.fmt.ms8 = ms8;
    h.fmt.lbads_4k = lb4k;
    h.fmt.pi_type = ms8 ? 2'd1 : 2'd0;
    h.ref_tag = $urandom();
    h.drop = drop;
    return h;
  endfunction

  // Send one beat on port 0, with random gaps
  // Inputs change only at the falling edge, so the DUT and its assertions
  // never see a change in the cycle of the edge that samples it.
  realtime p0_last_end = -1.0;

  task automatic p0_send(kh_beat_t b, int gap_pct);
    if ($realtime != p0_last_end) @(negedge clk_i);
    while ($urandom_range(99) < gap_pct) @(negedge clk_i);
    p0_beat  = b;
    p0_valid = 1'b1;
    @(posedge clk_i);
    while (!p0_ready) @(posedge clk_i);
    @(negedge clk_i);
    p0_valid = 1'b0;
    p0_last_end = $realtime;
  endtask

  // Send a whole chunk on port 0
  task automatic p0_chunk(int tag, int chunk, int beats, bit ms8, bit lb4k, bit err, bit cancel_mid,
                          bit fw, int fw_slot, int gap_pct, output wr_chunk_t c);
    kh_beat_t b;
    int meta_beats;
    int records;
    c.tag = tag;
    c.chunk = chunk;
    c.last_chunk = 1'b1;
    c.data = {};
    c.meta = {};
    records = lb4k ? beats / 128 : beats / 16;
    meta_beats = (ms8 && Cfg.pi_en) ? (records * 8 + 31) / 32 : 0;
    b = '0;
    b.kind = BeatHdr;
    b.data = BeatW'(make_hdr(tag, chunk, beats * 32, ms8, lb4k, fw_slot, fw, 1'b0));
    p0_send(b, gap_pct);
    for (int k = 0; k < beats + meta_beats; k++) begin
      b = '0;
      b.kind = (k < beats) ? BeatData : BeatMeta;
      b.data = rand_beat();
      b.bytes = (k < beats) ? 6'd32 : 6'((k == beats + meta_beats - 1 && (records % 4) != 0) ?
                                             8 * (records % 4) : 32);
      b.last = (k == beats + meta_beats - 1);
      b.err = b.last && err;
      if (k < beats) c.data.push_back(b.data);
      else c.meta.push_back(b.data);
      if (b.last && cancel_mid) cancel[tag] = 1'b1;
      p0_send(b, gap_pct);
    end
    if (!err && !cancel_mid && !fw) begin
      exp_bank_sel += beats;
      exp_meta_sel += meta_beats;
    end
    exp_payload_wr += beats;
  endtask

  // Media slot operations
  task automatic slot_op(kh_slot_op_e op, int slot, int tag, bit has_walker);
    sem_slot_req.get(1);
    @(negedge clk_i);
    slot_req.op = op;
    slot_req.slot = SlotW'(slot);
    slot_req.tag = TagW'(tag);
    slot_req.has_walker = has_walker;
    slot_req_valid = 1'b1;
    @(posedge clk_i);
    while (!slot_req_ready) @(posedge clk_i);
    @(negedge clk_i);
    slot_req_valid = 1'b0;
    sem_slot_req.put(1);
  endtask

  // Allocate a read slot and wait for its answer
  task automatic alloc_read(int tag, bit has_walker, output int slot);
    int n;
    n = rsp_slots.size();
    slot_op(SlotAllocRead, 0, tag, has_walker);
    while (rsp_slots.size() == 0) @(posedge clk_i);
    slot = rsp_slots.pop_front();
    model_take(slot, MRdMedia, "slot_rsp");
    m_owner[slot] = tag;
  endtask

  // One back-end write burst
  task automatic be_write(logic [BsIdW-1:0] id, logic [BsAddrW-1:0] addr, int len, int size,
                          logic [BeatW-1:0] data[$], bit partial_at, int partial_beat,
                          logic [1:0] exp_resp);
    sem_aw.get(1);
    @(negedge clk_i);
    bs_req.aw.id = id;
    bs_req.aw.addr = addr;
    bs_req.aw.len = 8'(len);
    bs_req.aw.size = 3'(size);
    bs_req.aw.burst = AxiBurstIncr;
    bs_req.aw_valid = 1'b1;
    @(posedge clk_i);
    while (!bs_rsp.aw_ready) @(posedge clk_i);
    b_exp.push_back('{id: id, resp: exp_resp});
    @(negedge clk_i);
    bs_req.aw_valid = 1'b0;
    for (int i = 0; i <= len; i++) begin
      while (!no_gaps && $urandom_range(99) < 10) @(negedge clk_i);
      bs_req.w.data  = data[i];
      bs_req.w.strb  = (partial_at && i == partial_beat) ? 32'hffff_fff0 : '1;
      bs_req.w.last  = (i == len);
      bs_req.w_valid = 1'b1;
      @(posedge clk_i);
      while (!bs_rsp.w_ready) @(posedge clk_i);
      @(negedge clk_i);
      bs_req.w_valid = 1'b0;
    end
    sem_aw.put(1);
  endtask

  // One back-end read burst
  task automatic be_read(logic [BsIdW-1:0] id, logic [BsAddrW-1:0] addr, int len, int size,
                         logic [BeatW-1:0] data[$], logic [1:0] exp_resp);
    sem_ar.get(1);
    @(negedge clk_i);
    bs_req.ar.id = id;
    bs_req.ar.addr = addr;
    bs_req.ar.len = 8'(len);
    bs_req.ar.size = 3'(size);
    bs_req.ar.burst = AxiBurstIncr;
    bs_req.ar_valid = 1'b1;
    @(posedge clk_i);
    while (!bs_rsp.ar_ready) @(posedge clk_i);
    for (int i = 0; i <= len; i++) begin
      r_exp.push_back('{id: id, data: (exp_resp == AxiRespOkay) ? data[i] : '0, resp: exp_resp,
                      last: (i == len), slot: int'(addr[18:12])});
    end
    @(negedge clk_i);
    bs_req.ar_valid = 1'b0;
    sem_ar.put(1);
  endtask

  // Read a whole write slot from the back end in random bursts
  task automatic be_read_slot(int slot, int beats, int meta_rows);
    int b;
    b = 0;
    while (b < beats) begin
      int len;
      logic [BeatW-1:0] d[$];
      len = no_gaps ? 31 : $urandom_range(0, 31);
      if (b + len >= beats) len = beats - b - 1;
      d = {};
      for (int i = 0; i <= len; i++) d.push_back(m_data[slot*128+b+i]);
      be_read(BsIdW'($urandom()), BsAddrW'(slot * 4096 + b * 32), len, 5, d, AxiRespOkay);
      exp_bank_sel += len + 1;
      b += len + 1;
    end
    if (meta_rows > 0) begin
      logic [BeatW-1:0] d[$];
      d = {};
      for (int i = 0; i < meta_rows; i++) d.push_back(m_meta[slot*2+i]);
      be_read(BsIdW'($urandom()), BsMetaBase + BsAddrW'(slot * 64), meta_rows - 1, 5, d,
              AxiRespOkay);
      exp_meta_sel += meta_rows;
    end
  endtask

  // Fill a whole read slot from the back end in random bursts
  task automatic be_write_slot(int slot, int beats, int meta_rows);
    int b;
    b = 0;
    while (b < beats) begin
      int len;
      logic [BeatW-1:0] d[$];
      len = no_gaps ? 31 : $urandom_range(0, 31);
      if (b + len >= beats) len = beats - b - 1;
      d = {};
      for (int i = 0; i <= len; i++) begin
        d.push_back(rand_beat());
        m_data[slot*128+b+i] = d[i];
      end
      be_write(BsIdW'($urandom()), BsAddrW'(slot * 4096 + b * 32), len, 5, d, 1'b0, 0, AxiRespOkay);
      exp_bank_sel += len + 1;
      b += len + 1;
    end
    if (meta_rows > 0) begin
      logic [BeatW-1:0] d[$];
      d = {};
      for (int i = 0; i < meta_rows; i++) begin
        d.push_back(rand_beat());
        m_meta[slot*2+i] = d[i];
      end
      be_write(BsIdW'($urandom()), BsMetaBase + BsAddrW'(slot * 64), meta_rows - 1, 5, d, 1'b0, 0,
               AxiRespOkay);
      exp_meta_sel += meta_rows;
    end
  endtask

  // Ask port 1 for a chunk and expect its stream
  task automatic chunk_read(int slot, int tag, int data_bytes, bit ms8, bit lb4k, bit drop, bit fw);
    kh_chunk_hdr_t h;
    kh_beat_t e;
    int beats;
    int records;
    int meta_beats;
    int meta_bytes;
    h = make_hdr(tag, $urandom_range(0, 100), data_bytes, ms8, lb4k, slot, fw, drop);
    beats = data_bytes / 32;
    records = lb4k ? data_bytes / 4096 : data_bytes / 512;
    meta_bytes = (ms8 && Cfg.pi_en) ? records * 8 : 0;
    meta_beats = (meta_bytes + 31) / 32;
    sem_chunk_rd.get(1);
    @(negedge clk_i);
    chunk_rd.hdr   = h;
    chunk_rd_valid = 1'b1;
    @(posedge clk_i);
    while (!chunk_rd_ready) @(posedge clk_i);
    if (!drop) begin
      e = '0;
      e.kind = BeatHdr;
      e.data = BeatW'(h);
      p1_exp.push_back(e);
      for (int m = 0; m < meta_beats; m++) begin
        e = '0;
        e.kind = BeatMeta;
        e.data = m_meta[slot*2+m];
        e.bytes = 6'((m == meta_beats - 1 && meta_bytes % 32 != 0) ? meta_bytes % 32 : 32);
        p1_exp.push_back(e);
      end
      for (int k = 0; k < beats; k++) begin
        e = '0;
        e.kind = BeatData;
        e.data = m_data[slot*128+k];
        e.bytes = 6'd32;
        e.last = (k == beats - 1);
        p1_exp.push_back(e);
      end
      exp_bank_sel += beats;
      exp_meta_sel += meta_beats;
      exp_payload_rd += beats;
    end
    if (!fw) model_free(slot);
    @(negedge clk_i);
    chunk_rd_valid = 1'b0;
    sem_chunk_rd.put(1);
  endtask

  // Firmware window access
  task automatic rb_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                           output logic [31:0] rdata, output logic err);
    sem_rb.get(1);
    @(negedge clk_i);
    rb_req.valid = 1'b1;
    rb_req.write = write;
    rb_req.addr  = addr;
    rb_req.wdata = wdata;
    rb_req.wstrb = 4'hf;
    @(posedge clk_i);
    while (!rb_rsp.ready) @(posedge clk_i);
    @(negedge clk_i);
    rb_req.valid = 1'b0;
    @(posedge clk_i);
    while (!rb_rsp.rvalid) @(posedge clk_i);
    rdata = rb_rsp.rdata;
    err   = rb_rsp.err;
    sem_rb.put(1);
  endtask

  task automatic rb_write(logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] d;
    logic e;
    rb_access(1'b1, addr, wdata, d, e);
    if (e) $fatal(1, "window write to %03h refused", addr);
  endtask

  task automatic rb_read(logic [11:0] addr, output logic [31:0] rdata);
    logic e;
    rb_access(1'b0, addr, '0, rdata, e);
    if (e) $fatal(1, "window read of %03h refused", addr);
  endtask

  // Wait for a firmware operation and return its status
  task automatic fw_wait(output logic [31:0] st);
    do rb_read(RegOpStatus, st); while (st[0]);
  endtask

  function automatic logic [7:0] epoch_now();
    return dut.u_regs.epoch_q;
  endfunction

  // --------------------------------------------------------------------------
  // Reset and idle
  // --------------------------------------------------------------------------

  task automatic drive_idle();
    p0_valid = 1'b0;
    p0_beat = '0;
    chunk_rd_valid = 1'b0;
    chunk_rd = '0;
    slot_req_valid = 1'b0;
    slot_req = '0;
    bs_req.aw_valid = 1'b0;
    bs_req.w_valid = 1'b0;
    bs_req.ar_valid = 1'b0;
    bs_req.aw = '0;
    bs_req.w = '0;
    bs_req.ar = '0;
    rb_req = '0;
    pm_ctl = '0;
    cancel = '0;
  endtask

  task automatic flush_expect();
    fill_exp = {};
    p1_exp = {};
    r_exp = {};
    b_exp = {};
    wmedia_q = {};
    rmedia_q = {};
    ready_q = {};
    rsp_slots = {};
    evt_seen = {};
    sem_slot_req = new(1);
    sem_aw = new(1);
    sem_ar = new(1);
    sem_rb = new(1);
    sem_chunk_rd = new(1);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    drive_idle();
    flush_expect();
    model_reset();
    repeat (cycles) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  task automatic wait_quiet();
    int n;
    n = 0;
    while (fill_exp.size() != 0 || p1_exp.size() != 0 || r_exp.size() != 0 || b_exp.size() != 0)
    begin
      @(posedge clk_i);
      n++;
      if (n > 20000) $fatal(1, "traffic did not drain");
    end
    repeat (20) @(posedge clk_i);
  endtask

  // Compare the window class counts with the model
  task automatic check_counts(string where);
    logic [31:0] v;
    rb_read(RegClassCount, v);
    if (int'(v[7:0]) != m_rd_count || int'(v[15:8]) != m_wr_count || int'(v[23:16]) != m_fw_count)
      $fatal(
          1,
          "%s: class counts rd %0d wr %0d fw %0d, model %0d %0d %0d",
          where,
          v[7:0],
          v[15:8],
          v[23:16],
          m_rd_count,
          m_wr_count,
          m_fw_count
      );
  endtask

  // Every slot reads FREE with class and owner 0, whatever its owner entry holds
  task automatic check_all_free(string where);
    logic [31:0] v;
    for (int s = 0; s < Slots; s++) begin
      rb_read(RegSlotStateBase + 12'(4 * s), v);
      if (v != '0) $fatal(1, "%s: SLOT_STATE of slot %0d reads %08h", where, s, v);
    end
  endtask

  // --------------------------------------------------------------------------
  // Directed tests
  // --------------------------------------------------------------------------

  task automatic test_first_cycle();
    logic [31:0] v;
    logic [BeatW-1:0] d[$];
    // An access in the first cycle after reset finds no slot open
    d = {'0};
    be_read(6'd1, 20'h00000, 0, 5, d, AxiRespSlvErr);
    rb_read(RegEpoch, v);
    if (v[7:0] != epoch_now()) $fatal(1, "epoch readback");
    check_counts("after reset");
    check_all_free("after reset");
    wait_quiet();
    $display("[%0d] first-cycle access after reset: ok", cycle);
  endtask

  task automatic test_write_path(bit ms8, bit lb4k);
    wr_chunk_t c;
    int slot;
    int rows;
    check_banks = 1'b1;
    p0_chunk(17, 3, 128, ms8, lb4k, 1'b0, 1'b0, 1'b0, 0, 0, c);
    fill_exp.push_back(c);
    wait_quiet();
    slot = wmedia_q.pop_front();
    rows = c.meta.size();
    be_read_slot(slot, 128, rows);
    wait_quiet();
    slot_op(SlotFree, slot, 17, 1'b0);
    model_free(slot);
    check_counts("write path");
    check_banks = 1'b0;
    $display("[%0d] write path (ms8 %0d, 4K %0d): slot %0d ok", cycle, ms8, lb4k, slot);
  endtask

  task automatic test_read_path(bit ms8, bit lb4k, int data_bytes);
    int slot;
    int rows;
    alloc_read(33, 1'b1, slot);
    rows = (ms8 && Cfg.pi_en) ? ((lb4k ? 1 : data_bytes / 512) * 8 + 31) / 32 : 0;
    be_write_slot(slot, data_bytes / 32, rows);
    wait_quiet();
    slot_op(SlotSetReady, slot, 33, 1'b0);
    m_state[slot] = MRdReady;
    chunk_read(slot, 33, data_bytes, ms8, lb4k, 1'b0, 1'b0);
    wait_quiet();
    check_counts("read path");
    $display("[%0d] read path (ms8 %0d, 4K %0d, %0d bytes): slot %0d ok", cycle, ms8, lb4k,
             data_bytes, slot);
  endtask

  task automatic test_firmware();
    logic [31:0] st;
    logic [31:0] v;
    logic [31:0] words[8];
    int slot;
    logic [7:0] ep;
    ep = epoch_now();

    // Allocate, write a beat, read it back
    rb_write(RegSlotOp, {ep, 2'b00, 2'd1, 1'b0, 9'd5, 10'd0});
    fw_wait(st);
    if (st[1]) $fatal(1, "firmware allocation refused");
    slot = int'(st[14:8]);
    model_take(slot, MFw, "firmware alloc");
    for (int w = 0; w < 8; w++) begin
      words[w] = $urandom();
      rb_write(RegStageBase + 12'(4 * w), words[w]);
    end
    rb_write(RegBeatOp, {ep, 3'b000, 1'b1, 1'b0, 5'd0, 7'(slot), 7'd77});
    fw_wait(st);
    if (st[1]) $fatal(1, "firmware beat write refused");
    for (int w = 0; w < 8; w++) rb_write(RegStageBase + 12'(4 * w), '0);
    rb_write(RegBeatOp, {ep, 3'b000, 1'b0, 1'b0, 5'd0, 7'(slot), 7'd77});
    fw_wait(st);
    for (int w = 0; w < 8; w++) begin
      rb_read(RegStageBase + 12'(4 * w), v);
      if (v != words[w]) $fatal(1, "staging word %0d read back %08h, wrote %08h", w, v, words[w]);
    end

    // Port 0 writes a firmware slot without allocating, port 1 reads it without freeing
    begin
      wr_chunk_t c;
      p0_chunk(5, 0, 128, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, slot, 10, c);
      foreach (c.data[k]) m_data[slot*128+k] = c.data[k];
      wait_quiet();
      chunk_read(slot, 5, 4096, 1'b0, 1'b0, 1'b0, 1'b1);
      wait_quiet();
      rb_write(RegBeatOp, {ep, 3'b000, 1'b0, 1'b0, 5'd0, 7'(slot), 7'd9});
      fw_wait(st);
      for (int w = 0; w < 8; w++) begin
        rb_read(RegStageBase + 12'(4 * w), v);
        if (v != m_data[slot*128+9][32*w+:32]) $fatal(1, "firmware read of a port 0 beat");
      end
    end
    rb_read(RegSlotStateBase + 12'(4 * slot), v);
    if (v[2:0] != 3'(StFw) || v[24:16] != 9'd5) $fatal(1, "firmware slot state %08h", v);

    // A stale epoch and a beat on a slot firmware does not own are refused
    rb_write(RegSlotOp, {ep + 8'd1, 2'b00, 2'd2, 1'b0, 9'd5, 3'b000, 7'(slot)});
    fw_wait(st);
    if (!st[1] || !st[2]) $fatal(1, "stale free not refused");
    rb_write(RegBeatOp, {ep, 3'b000, 1'b0, 1'b0, 5'd0, 7'((slot + 1) % Slots), 7'd0});
    fw_wait(st);
    if (!st[1]) $fatal(1, "beat on a slot not owned by firmware not refused");

    // A port 0 firmware chunk on a slot that is not FW_OWNED is discarded and reported
    begin
      wr_chunk_t c;
      evt_seen = {};
      p0_chunk(7, 0, 128, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, (slot + 1) % Slots, 10, c);
      wait_quiet();
      if (evt_seen.size() != 1 || evt_seen[0].kind != EvError || evt_seen[0].tag != 9'd7 ||
          evt_seen[0].status.sct != SctGeneric || evt_seen[0].status.sc != ScInternalError)
        $fatal(1, "no internal-error event for a firmware chunk on a slot firmware does not own");
      rb_read(RegSlotStateBase + 12'(4 * ((slot + 1) % Slots)), v);
      if (v[2:0] != 3'(StFree)) $fatal(1, "foreign firmware chunk changed slot state to %08h", v);
      $display("[%0d] firmware chunk on a foreign slot reported: ok", cycle);
    end

    // Firmware class cap
    begin
      int got[$];
      for (int i = 0; i < Cfg.fw_slot_cap; i++) begin
        rb_write(RegSlotOp, {ep, 2'b00, 2'd1, 1'b0, 9'd6, 10'd0});
        fw_wait(st);
        if (i < Cfg.fw_slot_cap - 1) begin
          if (st[1]) $fatal(1, "firmware allocation %0d refused under the cap", i);
          model_take(int'(st[14:8]), MFw, "firmware alloc");
          got.push_back(int'(st[14:8]));
        end else if (!st[1]) begin
          $fatal(1, "firmware allocation over the cap accepted");
        end
      end
      foreach (got[i]) begin
        rb_write(RegSlotOp, {ep, 2'b00, 2'd2, 1'b0, 9'd6, 3'b000, 7'(got[i])});
        fw_wait(st);
        if (st[1]) $fatal(1, "firmware free refused");
        model_free(got[i]);
      end
    end

    rb_write(RegSlotOp, {ep, 2'b00, 2'd2, 1'b0, 9'd5, 3'b000, 7'(slot)});
    fw_wait(st);
    if (st[1]) $fatal(1, "firmware free refused");
    model_free(slot);
    check_counts("firmware");
    $display("[%0d] firmware slots, staging, epoch and cap: ok", cycle);
  endtask

  task automatic test_slverr();
    int rslot;
    int wslot;
    logic [BeatW-1:0] d[$];
    logic [BeatW-1:0] keep;
    wr_chunk_t c;
    logic [31:0] v;

    // A write slot in MEDIA and a read slot in MEDIA
    p0_chunk(40, 0, 128, Cfg.pi_en, 1'b0, 1'b0, 1'b0, 1'b0, 0, 0, c);
    fill_exp.push_back(c);
    wait_quiet();
    wslot = wmedia_q.pop_front();
    alloc_read(41, 1'b1, rslot);
    d = {};
    for (int i = 0; i < 4; i++) d.push_back(rand_beat());
    be_write(6'd2, BsAddrW'(rslot * 4096), 3, 5, d, 1'b0, 0, AxiRespOkay);
    for (int i = 0; i < 4; i++) m_data[rslot*128+i] = d[i];
    wait_quiet();

    // Partial strobe: that beat is not written, the rest are
    keep = m_data[rslot*128+1];
    d = {rand_beat(), rand_beat(), rand_beat()};
    be_write(6'd3, BsAddrW'(rslot * 4096), 2, 5, d, 1'b1, 1, AxiRespSlvErr);
    m_data[rslot*128+0] = d[0];
    m_data[rslot*128+2] = d[2];
    wait_quiet();
    peek_row = rslot * RowsPerSlot;
    #0.001;
    if (peek_word[1] != keep) $fatal(1, "partial-strobe beat was written");

    // Wrong class and wrong state
    be_write(6'd4, BsAddrW'(wslot * 4096), 0, 5, {rand_beat()}, 1'b0, 0, AxiRespSlvErr);
    be_read(6'd5, BsAddrW'(rslot * 4096), 0, 5, {'0}, AxiRespSlvErr);
    be_write(6'd6, BsAddrW'(((rslot + 1) % Slots) * 4096), 0, 5, {rand_beat()}, 1'b0, 0,
             AxiRespSlvErr);

    // Outside the map, crossing 4 KiB, wrong size, unaligned
    be_write(6'd7, 20'h82000, 0, 5, {rand_beat()}, 1'b0, 0, AxiRespSlvErr);
    be_read(6'd8, 20'hfffe0, 0, 5, {'0}, AxiRespSlvErr);
    be_read(6'd9, BsAddrW'(wslot * 4096 + 4064), 1, 5, {'0, '0}, AxiRespSlvErr);
    be_write(6'd10, BsAddrW'(rslot * 4096 + 4064), 1, 5, {rand_beat(), rand_beat()}, 1'b0, 0,
             AxiRespSlvErr);
    be_read(6'd11, BsAddrW'(wslot * 4096), 0, 4, {'0}, AxiRespSlvErr);
    be_read(6'd12, BsAddrW'(wslot * 4096 + 4), 0, 5, {'0}, AxiRespSlvErr);

    // Metadata of a write slot is readable only where metadata is built in
    be_read(6'd13, BsMetaBase + BsAddrW'(wslot * 64), 1, 5, {m_meta[wslot*2], m_meta[wslot*2+1]},
            Cfg.pi_en ? AxiRespOkay : AxiRespSlvErr);
    if (Cfg.pi_en) exp_meta_sel += 2;
    wait_quiet();

    // The slot data survived every refused access
    d = {};
    for (int i = 0; i < 4; i++) d.push_back(m_data[wslot*128+i]);
    be_read(6'd14, BsAddrW'(wslot * 4096), 3, 5, d, AxiRespOkay);
    wait_quiet();
    slot_op(SlotSetReady, rslot, 41, 1'b0);
    m_state[rslot] = MRdReady;
    chunk_read(rslot, 41, 128, 1'b0, 1'b0, 1'b0, 1'b0);
    slot_op(SlotFree, wslot, 40, 1'b0);
    model_free(wslot);
    wait_quiet();
    rb_read(RegErrStatus, v);
    if (!v[0]) $fatal(1, "SLVERR not flagged in the error status");
    rb_write(RegErrStatus, 32'h7);
    check_counts("slverr");
    $display("[%0d] SLVERR rules: ok", cycle);
  endtask

  // Hold an allocation for a while, check that it waits, then free a slot
  task automatic alloc_blocked(int tag, bit has_walker, ref int held[$], output int slot);
    fork
      alloc_read(tag, has_walker, slot);
      begin
        repeat (300) @(posedge clk_i);
        if (rsp_slots.size() != 0)
          $fatal(1, "read allocated over its limit (walker %0d)", has_walker);
        slot_op(SlotFree, held[0], m_owner[held[0]], 1'b0);
        model_free(held[0]);
        void'(held.pop_front());
      end
    join
  endtask

  // A firmware allocation waits while every slot is in use. Two slots are
  // freed, because the slot held for port 0 may take the first.
  task automatic fw_alloc_full(ref int held[$]);
    logic [31:0] st;
    int fs;
    rb_write(RegSlotOp, {epoch_now(), 2'b00, 2'd1, 1'b0, 9'd14, 10'd0});
    repeat (300) @(posedge clk_i);
    rb_read(RegOpStatus, st);
    if (!st[0])
      $fatal(1, "firmware allocation answered with every slot in use: OP_STATUS %08h", st);
    for (int i = 0; i < 2; i++) begin
      slot_op(SlotFree, held[0], m_owner[held[0]], 1'b0);
      model_free(held[0]);
      void'(held.pop_front());
    end
    fw_wait(st);
    if (st[1]) $fatal(1, "firmware allocation refused once slots were freed: OP_STATUS %08h", st);
    fs = int'(st[14:8]);
    model_take(fs, MFw, "firmware alloc");
    rb_write(RegSlotOp, {epoch_now(), 2'b00, 2'd2, 1'b0, 9'd14, 3'b000, 7'(fs)});
    fw_wait(st);
    if (st[1]) $fatal(1, "firmware free refused");
    model_free(fs);
    $display("[%0d] firmware allocation waited for a slot with the buffer full: ok", cycle);
  endtask

  task automatic test_caps();
    int slots_rd[$];
    int slots_wr[$];
    int s;
    wr_chunk_t c;

    // Write class: the chunk after the cap stalls at its header
    for (int i = 0; i < Cfg.wr_slot_cap; i++) begin
      p0_chunk(100 + i, 0, 32, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0, 0, c);
      fill_exp.push_back(c);
    end
    wait_quiet();
    while (wmedia_q.size() != 0) slots_wr.push_back(wmedia_q.pop_front());
    check_counts("write cap");
    fork
      begin
        p0_chunk(300, 0, 32, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0, 0, c);
        fill_exp.push_back(c);
      end
      begin
        repeat (300) @(posedge clk_i);
        if (wmedia_q.size() != 0 || !(p0_valid && p0_beat.kind == BeatHdr))
          $fatal(1, "write allocated over the cap");
        slot_op(SlotFree, slots_wr[0], m_owner[slots_wr[0]], 1'b0);
        model_free(slots_wr[0]);
        void'(slots_wr.pop_front());
      end
    join
    wait_quiet();
    slots_wr.push_back(wmedia_q.pop_front());

    // The rest of the buffer goes to reads, then the buffer is full
    while (m_rd_count + m_wr_count < Slots) begin
      alloc_read(200, 1'b1, s);
      slots_rd.push_back(s);
    end
    check_counts("buffer full");
    alloc_blocked(201, 1'b1, slots_wr, s);
    slots_rd.push_back(s);
    fw_alloc_full(slots_rd);
    foreach (slots_wr[i]) begin
      slot_op(SlotFree, slots_wr[i], m_owner[slots_wr[i]], 1'b0);
      model_free(slots_wr[i]);
    end
    slots_wr = {};

    // Open reads stop at cap minus reserve, walker reads at the cap
    while (m_rd_count < RdOpenCap) begin
      alloc_read(202, 1'b0, s);
      slots_rd.push_back(s);
    end
    alloc_blocked(203, 1'b0, slots_rd, s);
    slots_rd.push_back(s);
    while (m_rd_count < Cfg.rd_slot_cap) begin
      alloc_read(204, 1'b1, s);
      slots_rd.push_back(s);
    end
    check_counts("read cap");
    alloc_blocked(205, 1'b1, slots_rd, s);
    slots_rd.push_back(s);
    foreach (slots_rd[i]) begin
      slot_op(SlotFree, slots_rd[i], m_owner[slots_rd[i]], 1'b0);
      model_free(slots_rd[i]);
    end
    check_counts("caps done");
    $display("[%0d] class caps, full buffer and walker reserve: ok", cycle);
  endtask

  task automatic test_cancel_err_drop();
    wr_chunk_t c;
    int s;
    // A final beat with err, and a cancel before the final beat, hand nothing on
    p0_chunk(60, 0, 128, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 0, 20, c);
    p0_chunk(61, 1, 128, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 0, 20, c);
    p0_chunk(62, 2, 64, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0, 20, c);
    fill_exp.push_back(c);
    wait_quiet();
    cancel[61] = 1'b0;
    s = wmedia_q.pop_front();
    slot_op(SlotFree, s, 62, 1'b0);
    model_free(s);
    check_counts("err and cancel");

    // A dropped chunk frees its slot without a stream
    alloc_read(70, 1'b1, s);
    slot_op(SlotSetReady, s, 70, 1'b0);
    m_state[s] = MRdReady;
    chunk_read(s, 70, 4096, 1'b0, 1'b0, 1'b1, 1'b0);
    wait_quiet();
    check_counts("drop");
    $display("[%0d] err, cancel and drop free their slots: ok", cycle);
  endtask

  // A chunk read of a slot owned by another tag is refused with an event
  task automatic test_bad_drain();
    int s;
    alloc_read(80, 1'b1, s);
    be_write_slot(s, 4, 0);
    wait_quiet();
    slot_op(SlotSetReady, s, 80, 1'b0);
    m_state[s] = MRdReady;
    evt_seen   = {};
    chunk_read(s, 81, 128, 1'b0, 1'b0, 1'b0, 1'b0);
    m_state[s] = MRdReady;
    m_rd_count++;
    wait_quiet();
    if (evt_seen.size() != 1 || evt_seen[0].kind != EvError || evt_seen[0].tag != 9'd81 ||
        evt_seen[0].status.sc != ScInternalError)
      $fatal(1, "no internal-error event for a foreign chunk read");
    chunk_read(s, 80, 128, 1'b0, 1'b0, 1'b0, 1'b0);
    wait_quiet();
    check_counts("bad drain");
    $display("[%0d] foreign chunk read reported: ok", cycle);
  endtask

  // Expect one refused free from kh_media, reported for the tag that asked
  task automatic expect_media_refusal(int slot, int tag, int state, int owner);
    logic [31:0] v;
    wait_quiet();
    if (evt_seen.size() != 1 || evt_seen[0].kind != EvError || evt_seen[0].tag != TagW'(tag) ||
        evt_seen[0].status.sc != ScInternalError)
      $fatal(1, "free of slot %0d by tag %0d: no internal-error event for the tag", slot, tag);
    evt_seen = {};
    rb_read(RegErrStatus, v);
    if (!v[2]) $fatal(1, "free of slot %0d by tag %0d: ERR_STATUS %08h", slot, tag, v);
    rb_write(RegErrStatus, 32'h4);
    rb_read(RegSlotStateBase + 12'(4 * slot), v);
    if (int'(v[2:0]) != state || int'(v[24:16]) != owner)
      $fatal(1, "free of slot %0d by tag %0d changed it to %08h", slot, tag, v);
  endtask

  // A free names the owner tag, and a free by any other tag is refused
  task automatic test_free_owner();
    wr_chunk_t c;
    logic [31:0] st;
    logic [31:0] v;
    int ws;
    int rs;
    int fs;
    logic [7:0] ep;

    // Write slot in MEDIA
    p0_chunk(90, 0, 32, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0, 0, c);
    fill_exp.push_back(c);
    wait_quiet();
    ws = wmedia_q.pop_front();
    evt_seen = {};
    slot_op(SlotFree, ws, 91, 1'b0);
    expect_media_refusal(ws, 91, StMedia, 90);

    // Read slot in MEDIA, then READY, and a port 1 drop by another tag
    alloc_read(92, 1'b1, rs);
    slot_op(SlotFree, rs, 93, 1'b0);
    expect_media_refusal(rs, 93, StMedia, 92);
    slot_op(SlotSetReady, rs, 92, 1'b0);
    m_state[rs] = MRdReady;
    slot_op(SlotFree, rs, 93, 1'b0);
    expect_media_refusal(rs, 93, StReady, 92);
    chunk_read(rs, 94, 4096, 1'b0, 1'b0, 1'b1, 1'b0);
    m_state[rs] = MRdReady;
    m_rd_count++;
    wait_quiet();
    if (evt_seen.size() != 1 || evt_seen[0].tag != 9'd94 || evt_seen[0].status.sc != ScInternalError)
      $fatal(1, "port 1 drop of slot %0d by tag 94: no internal-error event", rs);
    evt_seen = {};
    rb_write(RegErrStatus, 32'h7);
    rb_read(RegSlotStateBase + 12'(4 * rs), v);
    if (v[2:0] != 3'(StReady)) $fatal(1, "foreign drop changed slot %0d to %08h", rs, v);
    check_counts("refused frees");

    // The owners free their slots
    slot_op(SlotFree, ws, 90, 1'b0);
    model_free(ws);
    slot_op(SlotFree, rs, 92, 1'b0);
    model_free(rs);
    wait_quiet();
    if (evt_seen.size() != 0) $fatal(1, "free by the owner reported an error");
    check_counts("owner frees");

    // Firmware slot freed by another tag
    ep = epoch_now();
    rb_write(RegSlotOp, {ep, 2'b00, 2'd1, 1'b0, 9'd11, 10'd0});
    fw_wait(st);
    if (st[1]) $fatal(1, "firmware allocation refused");
    fs = int'(st[14:8]);
    model_take(fs, MFw, "firmware alloc");
    rb_write(RegSlotOp, {ep, 2'b00, 2'd2, 1'b0, 9'd12, 3'b000, 7'(fs)});
    fw_wait(st);
    if (!st[1] || st[2])
      $fatal(1, "firmware free by tag 12 of a slot of tag 11: OP_STATUS %08h", st);
    rb_read(RegSlotStateBase + 12'(4 * fs), v);
    if (v[2:0] != 3'(StFw) || v[24:16] != 9'd11)
      $fatal(1, "refused firmware free changed slot to %08h", v);
    rb_write(RegSlotOp, {ep, 2'b00, 2'd2, 1'b0, 9'd11, 3'b000, 7'(fs)});
    fw_wait(st);
    if (st[1]) $fatal(1, "firmware free by the owner refused: OP_STATUS %08h", st);
    model_free(fs);
    check_counts("firmware owner free");
    $display("[%0d] frees by a tag that does not own the slot refused: ok", cycle);
  endtask

  // A refused kh_media operation is answered only after its event has been
  // taken, and the firmware hold lasts from a short firmware chunk's header
  // until its check error has been taken and its final beat granted
  task automatic test_error_order();
    wr_chunk_t c;
    logic [31:0] st;
    logic [31:0] v;
    int ws;
    int fs;
    int n_acks;
    int n_taken;
    int wait_n;
    logic [7:0] ep;

    // Write slot in MEDIA, owned by tag 95
    p0_chunk(95, 0, 32, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0, 0, c);
    fill_exp.push_back(c);
    wait_quiet();
    ws = wmedia_q.pop_front();

    // A free by tag 96 and a set-ready of a write slot, each with the event held back
    for (int k = 0; k < 2; k++) begin
      string what;
      what = (k == 0) ? "free" : "set-ready";
      evt_seen = {};
      evt_ready_pct = 0;
      repeat (2) @(posedge clk_i);
      n_acks  = media_ack_evts.size();
      n_taken = evt_taken_n;
      fork
        slot_op(k == 0 ? SlotFree : SlotSetReady, ws, 96, 1'b0);
      join_none
      repeat (40) @(posedge clk_i);
      if (media_ack_evts.size() != n_acks)
        $fatal(1, "refused %s of slot %0d answered before its error event was taken", what, ws);
      if (!evt_valid) $fatal(1, "refused operation offers no error event");
      $display("[%0d] refused %s held for 40 cycles behind its event", cycle, what);
      evt_ready_pct = 100;
      wait fork;
      if (media_ack_evts.size() != n_acks + 1 || media_ack_evts[n_acks] != n_taken + 1)
        $fatal(
            1,
            "refused operation answered with %0d events taken, expected 1",
            media_ack_evts[n_acks] - n_taken
        );
      expect_media_refusal(ws, 96, StMedia, 95);
    end

    // Good operations are answered without any event
    n_taken = evt_taken_n;
    slot_op(SlotFree, ws, 95, 1'b0);
    model_free(ws);
    if (media_ack_evts[$] != n_taken || evt_taken_n != n_taken)
      $fatal(1, "free by the owner answered with an event");

    // Firmware slot of tag 5
    ep = epoch_now();
    rb_write(RegSlotOp, {ep, 2'b00, 2'd1, 1'b0, 9'd5, 10'd0});
    fw_wait(st);
    if (st[1]) $fatal(1, "firmware allocation refused");
    fs = int'(st[14:8]);
    model_take(fs, MFw, "firmware alloc");

    // One-beat firmware chunk of tag 7 on a slot it does not own, event held back
    evt_seen = {};
    evt_ready_pct = 0;
    repeat (2) @(posedge clk_i);
    p0_chunk(7, 0, 1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, (fs + 1) % Slots, 0, c);
    repeat (40) begin
      @(posedge clk_i);
      if (!fw_hold) $fatal(1, "firmware hold fell before the check error was taken");
    end
    if (!evt_valid || evt.tag != 9'd7 || evt.status.sc != ScInternalError)
      $fatal(1, "no internal-error event offered for the firmware chunk of tag 7");
    evt_ready_pct = 100;
    wait_n = 0;
    while (fw_hold) begin
      @(posedge clk_i);
      if (++wait_n > 8) $fatal(1, "firmware hold still up %0d cycles after release", wait_n);
    end
    if (evt_seen.size() != 1)
      $fatal(1, "firmware hold fell with %0d events taken", evt_seen.size());
    evt_seen = {};
    rb_write(RegErrStatus, 32'h7);
    $display("[%0d] firmware hold kept until the check error was taken (%0d cycles after release)",
             cycle, wait_n);

    // A good firmware chunk: the hold lasts until its final beat is granted
    fork
      p0_chunk(5, 0, 4, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, fs, 0, c);
      begin
        @(posedge clk_i);
        while (!(p0_valid && p0_beat.kind == BeatHdr)) @(posedge clk_i);
        while (!(p0_valid && p0_ready && p0_beat.last)) begin
          if (!fw_hold) $fatal(1, "firmware hold fell inside a good firmware chunk");
          @(posedge clk_i);
        end
      end
    join
    foreach (c.data[k]) m_data[fs*128+k] = c.data[k];
    wait_n = 0;
    while (fw_hold) begin
      @(posedge clk_i);
      if (++wait_n > 16) $fatal(1, "firmware hold still up %0d cycles after the last beat", wait_n);
    end
    check_slot_banks(fs, 4);
    if (evt_seen.size() != 0) $fatal(1, "good firmware chunk raised an event");

    rb_write(RegSlotOp, {ep, 2'b00, 2'd2, 1'b0, 9'd5, 3'b000, 7'(fs)});
    fw_wait(st);
    if (st[1]) $fatal(1, "firmware free refused");
    model_free(fs);
    rb_read(RegErrStatus, v);
    if (v[1:0] != 2'b00) $fatal(1, "ERR_STATUS %08h after the good firmware chunk", v);
    check_counts("error order");
    $display("[%0d] error order of kh_media refusals and firmware chunks: ok", cycle);
  endtask

  // Run firmware beats while the back end streams reads and writes without a
  // gap. The time is taken from before the BEAT_OP write to the OP_STATUS read
  // that shows busy clear. It includes the window accesses, so the check is
  // stricter than the bound.
  bit fw_stream_stop;

  task automatic test_fw_bound();
    int ws[$];
    int rs[$];
    int fs;
    logic [31:0] st;
    logic [7:0] ep;
    wr_chunk_t c;
    longint worst_wr;
    longint worst_rd;

    ep = epoch_now();
    rb_write(RegSlotOp, {ep, 2'b00, 2'd1, 1'b0, 9'd13, 10'd0});
    fw_wait(st);
    if (st[1]) $fatal(1, "firmware allocation refused");
    fs = int'(st[14:8]);
    model_take(fs, MFw, "firmware alloc");
    for (int i = 0; i < BoundSlots; i++) begin
      p0_chunk(180 + i, 0, 128, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0, 0, c);
      fill_exp.push_back(c);
    end
    wait_quiet();
    while (wmedia_q.size() != 0) ws.push_back(wmedia_q.pop_front());
    for (int i = 0; i < BoundSlots; i++) begin
      int s;
      alloc_read(190 + i, 1'b1, s);
      rs.push_back(s);
    end

    no_gaps = 1'b1;
    fw_stream_stop = 1'b0;
    worst_wr = 0;
    worst_rd = 0;
    fork
      begin
        int i;
        i = 0;
        while (!fw_stream_stop) begin
          be_read_slot(ws[i%BoundSlots], 128, 0);
          i++;
        end
      end
      begin
        int i;
        i = 0;
        while (!fw_stream_stop) begin
          be_write_slot(rs[i%BoundSlots], 128, 0);
          i++;
        end
      end
      begin
        repeat (200) @(posedge clk_i);
        for (int n = 0; n < 32; n++) begin
          logic [31:0] words[8];
          logic [31:0] v;
          longint start;
          int beat;
          beat = $urandom_range(0, 127);
          for (int w = 0; w < 8; w++) begin
            words[w] = $urandom();
            rb_write(RegStageBase + 12'(4 * w), words[w]);
          end
          start = cycle;
          rb_write(RegBeatOp, {ep, 3'b000, 1'b1, 1'b0, 5'd0, 7'(fs), 7'(beat)});
          fw_wait(st);
          if (st[1]) $fatal(1, "firmware beat write refused under back-end traffic");
          if (cycle - start > worst_wr) worst_wr = cycle - start;
          for (int w = 0; w < 8; w++) rb_write(RegStageBase + 12'(4 * w), '0);
          start = cycle;
          rb_write(RegBeatOp, {ep, 3'b000, 1'b0, 1'b0, 5'd0, 7'(fs), 7'(beat)});
          fw_wait(st);
          if (st[1]) $fatal(1, "firmware beat read refused under back-end traffic");
          if (cycle - start > worst_rd) worst_rd = cycle - start;
          for (int w = 0; w < 8; w++) begin
            rb_read(RegStageBase + 12'(4 * w), v);
            if (v != words[w])
              $fatal(1, "firmware beat %0d word %0d read %08h, wrote %08h", beat, w, v, words[w]);
          end
        end
        fw_stream_stop = 1'b1;
      end
    join
    no_gaps = 1'b0;
    wait_quiet();
    $display("[%0d] firmware beats under back-end streams: worst %0d cycles write, %0d read",
             cycle, worst_wr, worst_rd);
    if (worst_wr > FwBeatCycles || worst_rd > FwBeatCycles)
      $fatal(1, "firmware beat command over %0d cycles under back-end traffic", FwBeatCycles);

    // Return every slot
    foreach (ws[i]) begin
      slot_op(SlotFree, ws[i], m_owner[ws[i]], 1'b0);
      model_free(ws[i]);
    end
    foreach (rs[i]) begin
      slot_op(SlotFree, rs[i], m_owner[rs[i]], 1'b0);
      model_free(rs[i]);
    end
    rb_write(RegSlotOp, {ep, 2'b00, 2'd2, 1'b0, 9'd13, 3'b000, 7'(fs)});
    fw_wait(st);
    if (st[1]) $fatal(1, "firmware free refused");
    model_free(fs);
    wait_quiet();
    check_counts("firmware bound");
  endtask

  // Firmware allocations started 0 to 7 cycles before or after a read
  // allocation or a port 0 chunk. A read allocation granted just before the
  // firmware offer leaves the candidate stale, but the slot held for port 0
  // never does, since it is not taken while firmware allocates. Each must be
  // answered with a slot, since firmware is under its cap.
  task automatic test_fw_alloc_race();
    fw_stale_alloc = 0;
    fw_stale_held  = 0;
    for (int i = 0; i < 64; i++) begin
      logic [31:0] st;
      wr_chunk_t c;
      int rs;
      int fs;
      int lead;
      bit use_p0;
      use_p0 = i[0];
      lead   = (i >> 1) % 8;
      rs     = -1;
      fork
        begin
          if (!i[4]) repeat (lead) @(posedge clk_i);
          rb_write(RegSlotOp, {epoch_now(), 2'b00, 2'd1, 1'b0, 9'd15, 10'd0});
          fw_wait(st);
        end
        begin
          if (i[4]) repeat (lead) @(posedge clk_i);
          if (use_p0) begin
            p0_chunk(16, 0, 16, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0, 0, c);
            fill_exp.push_back(c);
          end else begin
            alloc_read(17, 1'b1, rs);
          end
        end
      join
      if (st[1] || st[2])
        $fatal(
            1,
            "firmware allocation %0d beside a %s refused: OP_STATUS %08h",
            i,
            use_p0 ? "port 0 chunk" : "read allocation",
            st
        );
      fs = int'(st[14:8]);
      model_take(fs, MFw, "firmware alloc");
      rb_write(RegSlotOp, {epoch_now(), 2'b00, 2'd2, 1'b0, 9'd15, 3'b000, 7'(fs)});
      fw_wait(st);
      if (st[1]) $fatal(1, "firmware free refused");
      model_free(fs);
      wait_quiet();
      if (use_p0) rs = wmedia_q.pop_front();
      slot_op(SlotFree, rs, m_owner[rs], 1'b0);
      model_free(rs);
    end
    check_counts("firmware allocation race");
    $display(
        "[%0d] firmware allocations on a stale candidate: %0d after an allocation, %0d after the held slot",
        cycle, fw_stale_alloc, fw_stale_held);
    if (fw_stale_alloc == 0) $fatal(1, "the race did not reach a stale candidate");
    if (fw_stale_held != 0) $fatal(1, "the slot held for port 0 left a firmware candidate stale");
  endtask

  // Keep a read allocation offered in every cycle while firmware allocates.
  // The media client then allocates every third cycle, the period of a
  // firmware retry, and the round-robin grant puts each of its allocations in
  // the cycle before a firmware execute stage. Every start offset is tried,
  // and each firmware allocation must end within FwAllocCycles of its SLOT_OP
  // write, measured from before the write to the OP_STATUS read that shows
  // busy clear, so the check is stricter than the bound.
  localparam int FwAllocCycles = 20;

  task automatic test_fw_alloc_starve();
    int stale_before;
    int limit;
    longint worst;

    stale_before = fw_stale_alloc;
    worst = 0;
    limit = int'(Cfg.rd_slot_cap) - m_rd_count;
    for (int lead = 0; lead < 6; lead++) begin
      logic [31:0] st;
      longint start;
      longint waited;
      bit fw_done;
      int fs;

      fw_done   = 1'b0;
      starve_on = 1'b1;
      fork
        begin
          @(negedge clk_i);
          slot_req.op = SlotAllocRead;
          slot_req.slot = '0;
          slot_req.tag = TagW'(40 + lead);
          slot_req.has_walker = 1'b1;
          slot_req_valid = 1'b1;
          while (!fw_done && starve_taken < limit - 1) @(negedge clk_i);
          slot_req_valid = 1'b0;
        end
        begin
          repeat (8 + lead) @(posedge clk_i);
          start = cycle;
          rb_write(RegSlotOp, {epoch_now(), 2'b00, 2'd1, 1'b0, 9'd21, 10'd0});
          fw_wait(st);
          waited  = cycle - start;
          fw_done = 1'b1;
        end
      join
      // Let the last read allocation, held back by firmware, be answered
      repeat (2) @(posedge clk_i);
      while (dut.alloc_pend_q || slot_rsp_valid) @(posedge clk_i);
      repeat (2) @(posedge clk_i);
      starve_on = 1'b0;

      if (st[1] || st[2])
        $fatal(1, "firmware allocation beside read allocations refused: OP_STATUS %08h", st);
      fs = int'(st[14:8]);
      model_take(fs, MFw, "firmware alloc");
      $display(
          "[%0d] firmware allocation at offset %0d beside read allocations: %0d cycles, %0d reads",
          cycle, lead, waited, rsp_slots.size());
      if (waited > worst) worst = waited;

      // Return the firmware slot and every read slot
      rb_write(RegSlotOp, {epoch_now(), 2'b00, 2'd2, 1'b0, 9'd21, 3'b000, 7'(fs)});
      fw_wait(st);
      if (st[1]) $fatal(1, "firmware free refused");
      model_free(fs);
      while (rsp_slots.size() != 0) begin
        int rs;
        rs = rsp_slots.pop_front();
        model_take(rs, MRdMedia, "slot_rsp");
        m_owner[rs] = 40 + lead;
        slot_op(SlotFree, rs, 40 + lead, 1'b0);
        model_free(rs);
      end
      check_counts("firmware allocation beside read allocations");
    end

    $display(
        "[%0d] firmware allocations beside read allocations: worst %0d cycles, %0d stale retries",
        cycle, worst, fw_stale_alloc - stale_before);
    if (fw_stale_alloc == stale_before)
      $fatal(1, "no read allocation landed in the cycle before a firmware execute stage");
    if (worst > FwAllocCycles)
      $fatal(
          1,
          "firmware allocation waited %0d cycles beside read allocations, over %0d",
          worst,
          FwAllocCycles
      );
  endtask

  // Back-end bursts with backpressure while every handshake input is flipped
  task automatic test_axi_inputs();
    int rs[$];
    int ws;
    wr_chunk_t c;
    b_ready_pct  = 70;
    r_ready_pct  = 70;
    axi_probes   = 0;
    axi_w_probes = 0;
    p0_chunk(18, 0, 128, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0, 0, c);
    fill_exp.push_back(c);
    wait_quiet();
    ws = wmedia_q.pop_front();
    for (int i = 0; i < 2; i++) begin
      int s;
      alloc_read(19 + i, 1'b1, s);
      rs.push_back(s);
    end
    axi_probe = 1'b1;
    fork
      foreach (rs[i]) be_write_slot(rs[i], 128, 0);
      be_read_slot(ws, 128, 0);
    join
    wait_quiet();
    axi_probe   = 1'b0;
    b_ready_pct = 100;
    r_ready_pct = 100;
    $display(
        "[%0d] back-end handshake inputs flipped alone in %0d cycles, %0d with a burst open to W: ok",
        cycle, axi_probes, axi_w_probes);
    if (axi_w_probes == 0) $fatal(1, "no probe cycle held a write burst open to W");
    slot_op(SlotFree, ws, 18, 1'b0);
    model_free(ws);
    foreach (rs[i]) begin
      slot_op(SlotFree, rs[i], 19 + i, 1'b0);
      model_free(rs[i]);
    end
    check_counts("back-end handshakes");
  endtask

  // --------------------------------------------------------------------------
  // Random traffic on all four ports
  // --------------------------------------------------------------------------

  int next_tag;
  bit rnd_fw;
  bit rnd_err;
  bit rnd_full;
  bit writer_done;
  bit reader_done;

  function automatic int new_tag();
    next_tag = (next_tag + 1) % 400;
    cancel[next_tag] = 1'b0;
    return next_tag;
  endfunction

  task automatic host_writer(int chunks);
    for (int i = 0; i < chunks; i++) begin
      wr_chunk_t c;
      bit ms8;
      bit lb4k;
      bit err;
      bit cxl;
      int beats;
      int tag;
      ms8   = Cfg.pi_en && $urandom_range(1);
      lb4k  = rnd_full ? 1'b0 : 1'($urandom_range(1));
      beats = (lb4k || rnd_full) ? 128 : 16 * $urandom_range(1, 8);
      err   = rnd_err && ($urandom_range(99) < 8);
      cxl   = rnd_err && !err && ($urandom_range(99) < 5);
      tag   = new_tag();
      p0_chunk(tag, i, beats, ms8, lb4k, err, cxl, 1'b0, 0, 15, c);
      if (!err && !cxl) fill_exp.push_back(c);
    end
    writer_done = 1'b1;
  endtask

  task automatic backend_reader();
    forever begin
      int s;
      int rows;
      while (wmedia_q.size() == 0) @(posedge clk_i);
      s = wmedia_q.pop_front();
      rows = m_rows[s];
      be_read_slot(s, m_beats[s], rows);
      if (rnd_err && $urandom_range(99) < 20) begin
        be_read(6'd63, 20'h82000 + BsAddrW'($urandom_range(0, 100) * 32), 0, 5, {'0},
                AxiRespSlvErr);
      end
      while (r_exp.size() != 0) @(posedge clk_i);
      slot_op(SlotFree, s, m_owner[s], 1'b0);
      model_free(s);
    end
  endtask

  task automatic media_reader(int chunks);
    for (int i = 0; i < chunks; i++) begin
      int s;
      alloc_read(new_tag(), 1'($urandom_range(1)), s);
      rmedia_q.push_back(s);
    end
    reader_done = 1'b1;
  endtask

  task automatic backend_writer();
    forever begin
      int s;
      while (rmedia_q.size() == 0) @(posedge clk_i);
      s = rmedia_q.pop_front();
      be_write_slot(s, 128, Cfg.pi_en ? 2 : 0);
      while (b_exp.size() != 0) @(posedge clk_i);
      slot_op(SlotSetReady, s, 0, 1'b0);
      m_state[s] = MRdReady;
      ready_q.push_back(s);
    end
  endtask

  task automatic host_reader();
    forever begin
      int s;
      bit ms8;
      bit lb4k;
      while (ready_q.size() == 0) @(posedge clk_i);
      s = ready_q.pop_front();
      ms8 = Cfg.pi_en && (rnd_full || $urandom_range(1) == 1);
      lb4k = !rnd_full && $urandom_range(1) == 1;
      chunk_read(s, m_owner[s], (lb4k || rnd_full) ? 4096 : 512 * $urandom_range(1, 8), ms8, lb4k,
                 rnd_err && ($urandom_range(99) < 10), 1'b0);
    end
  endtask

  task automatic firmware_user();
    forever begin
      logic [31:0] st;
      logic [31:0] v;
      int slot;
      repeat ($urandom_range(50, 400)) @(posedge clk_i);
      rb_write(RegSlotOp, {epoch_now(), 2'b00, 2'd1, 1'b0, 9'd7, 10'd0});
      fw_wait(st);
      if (st[1]) $fatal(1, "firmware allocation under traffic refused: OP_STATUS %08h", st);
      slot = int'(st[14:8]);
      model_take(slot, MFw, "firmware alloc");
      rb_write(RegStageBase, 32'hcafe0000 | 32'(slot));
      rb_write(RegBeatOp, {epoch_now(), 3'b000, 1'b1, 1'b0, 5'd0, 7'(slot), 7'(slot)});
      fw_wait(st);
      rb_write(RegStageBase, 32'h0);
      rb_write(RegBeatOp, {epoch_now(), 3'b000, 1'b0, 1'b0, 5'd0, 7'(slot), 7'(slot)});
      fw_wait(st);
      rb_read(RegStageBase, v);
      if (v != (32'hcafe0000 | 32'(slot))) $fatal(1, "firmware beat under traffic: %08h", v);
      rb_write(RegSlotOp, {epoch_now(), 2'b00, 2'd2, 1'b0, 9'd7, 3'b000, 7'(slot)});
      fw_wait(st);
      if (st[1]) $fatal(1, "firmware free refused under traffic");
      model_free(slot);
    end
  endtask

  task automatic random_run(int chunks, int pct);
    fill_ready_pct = pct;
    p1_ready_pct = pct;
    rsp_ready_pct = pct;
    evt_ready_pct = pct;
    r_ready_pct = pct;
    b_ready_pct = pct;
    writer_done = 1'b0;
    reader_done = 1'b0;
    fork
      begin
        host_writer(chunks);
        forever @(posedge clk_i);
      end
      begin
        media_reader(chunks);
        forever @(posedge clk_i);
      end
      backend_reader();
      backend_writer();
      host_reader();
      begin
        if (rnd_fw) firmware_user();
        forever @(posedge clk_i);
      end
      begin
        int wait_cycles;
        wait_cycles = 0;
        while (!writer_done || !reader_done || fill_exp.size() != 0 || p1_exp.size() != 0 ||
               ready_q.size() != 0 ||
               rmedia_q.size() != 0 || wmedia_q.size() != 0 || m_rd_count != 0 ||
               m_wr_count != 0) begin
          @(posedge clk_i);
          wait_cycles++;
          if (wait_cycles > 150000) $fatal(1, "random run did not finish");
        end
      end
    join_any
    disable fork;
    @(negedge clk_i);
    fill_ready_pct = 100;
    p1_ready_pct = 100;
    rsp_ready_pct = 100;
    evt_ready_pct = 100;
    r_ready_pct = 100;
    b_ready_pct = 100;
    drive_idle();
    sem_slot_req = new(1);
    sem_aw = new(1);
    sem_ar = new(1);
    sem_rb = new(1);
    sem_chunk_rd = new(1);
    // Free the firmware slots left by the stopped process, as firmware would
    // after reading the slot table
    if (rnd_fw) begin
      logic [31:0] st;
      fw_wait(st);
      for (int s = 0; s < Slots; s++) begin
        logic [31:0] v;
        rb_read(RegSlotStateBase + 12'(4 * s), v);
        if (v[2:0] == 3'(StFw)) begin
          rb_write(RegSlotOp, {epoch_now(), 2'b00, 2'd2, 1'b0, 9'd7, 3'b000, 7'(s)});
          fw_wait(st);
          if (st[1]) $fatal(1, "free of firmware slot %0d refused", s);
          if (m_state[s] == MFw) model_free(s);
        end
      end
      if (m_fw_count != 0) $fatal(1, "model holds firmware slots the DUT does not");
    end
    wait_quiet();
  endtask

  // All four ports stream at once and share the banks. Each port moves 16
  // slots, and each must finish within 1/0.9 of its beat count.
  task automatic test_conflict_rate();
    int wr_slots[$];
    int rd_ready_slots[$];
    int rd_fill_slots[$];
    longint start;
    longint done[4];
    int beats;
    wr_chunk_t c;
    beats = RateSlots * 128;

    // Set up filled write slots and ready read slots
    for (int i = 0; i < RateSlots; i++) begin
      p0_chunk(120 + i, 0, 128, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0, 0, c);
      fill_exp.push_back(c);
    end
    wait_quiet();
    while (wmedia_q.size() != 0) wr_slots.push_back(wmedia_q.pop_front());
    for (int i = 0; i < 2 * RateSlots; i++) begin
      int s;
      alloc_read(140 + i, 1'b1, s);
      if (i < RateSlots) rd_ready_slots.push_back(s);
      else rd_fill_slots.push_back(s);
    end
    foreach (rd_ready_slots[i]) be_write_slot(rd_ready_slots[i], 128, 0);
    wait_quiet();
    foreach (rd_ready_slots[i]) begin
      slot_op(SlotSetReady, rd_ready_slots[i], 140 + i, 1'b0);
      m_state[rd_ready_slots[i]] = MRdReady;
    end

    // Stream on all four ports
    no_gaps = 1'b1;
    @(negedge clk_i);
    start = cycle;
    fork
      begin
        for (int i = 0; i < RateSlots; i++) begin
          p0_chunk(160 + i, 0, 128, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0, 0, c);
          fill_exp.push_back(c);
        end
        done[0] = cycle;
      end
      begin
        foreach (rd_ready_slots[i])
        chunk_read(rd_ready_slots[i], 140 + i, 4096, 1'b0, 1'b0, 1'b0, 1'b0);
        while (p1_exp.size() != 0) @(posedge clk_i);
        done[1] = cycle;
      end
      begin
        foreach (rd_fill_slots[i]) be_write_slot(rd_fill_slots[i], 128, 0);
        while (b_exp.size() != 0) @(posedge clk_i);
        done[2] = cycle;
      end
      begin
        foreach (wr_slots[i]) be_read_slot(wr_slots[i], 128, 0);
        while (r_exp.size() != 0) @(posedge clk_i);
        done[3] = cycle;
      end
    join
    no_gaps = 1'b0;
    for (int p = 0; p < 4; p++) begin
      real rate;
      rate = real'(beats) / real'(done[p] - start);
      $display("[%0d] four ports at once: port %0d moved %0d beats in %0d cycles (%.3f per cycle)",
               cycle, p, beats, done[p] - start, rate);
      if (rate < 0.9) $fatal(1, "port %0d below 0.9 beats per cycle under bank conflicts", p);
    end

    // Return every slot
    wait_quiet();
    while (wmedia_q.size() != 0) wr_slots.push_back(wmedia_q.pop_front());
    foreach (wr_slots[i]) begin
      slot_op(SlotFree, wr_slots[i], m_owner[wr_slots[i]], 1'b0);
      model_free(wr_slots[i]);
    end
    foreach (rd_fill_slots[i]) begin
      slot_op(SlotFree, rd_fill_slots[i], m_owner[rd_fill_slots[i]], 1'b0);
      model_free(rd_fill_slots[i]);
    end
    wait_quiet();
    check_counts("conflict rate");
  endtask

  // Buffer activity: bank selects against one write and one read per payload beat
  task automatic test_activity();
    logic [31:0] bank;
    logic [31:0] meta;
    logic [31:0] pw;
    logic [31:0] pr;
    real ratio;
    rb_write(RegCntCtrl, 32'h1);
    exp_bank_sel = 0;
    exp_meta_sel = 0;
    exp_payload_wr = 0;
    exp_payload_rd = 0;
    rnd_fw = 1'b0;
    rnd_err = 1'b0;
    rnd_full = 1'b1;
    fills_seen = 0;
    random_run(60, 100);
    rnd_full = 1'b0;
    repeat (10) @(posedge clk_i);
    rb_read(RegBankSel, bank);
    rb_read(RegMetaSel, meta);
    rb_read(RegPayloadWr, pw);
    rb_read(RegPayloadRd, pr);
    if (longint'(bank) != exp_bank_sel || longint'(meta) != exp_meta_sel)
      $fatal(
          1,
          "bank counters %0d/%0d, testbench issued %0d/%0d",
          bank,
          meta,
          exp_bank_sel,
          exp_meta_sel
      );
    if (longint'(pw) != exp_payload_wr || longint'(pr) != exp_payload_rd)
      $fatal(
          1,
          "payload counters %0d/%0d, testbench sent %0d/%0d",
          pw,
          pr,
          exp_payload_wr,
          exp_payload_rd
      );
    if (pw == 0 || pr == 0) $fatal(1, "no payload in the activity run");
    ratio = real'(bank + meta) / real'(pw + pr);
    $display("[%0d] buffer activity: %0d bank + %0d meta accesses for %0d + %0d payload beats",
             cycle, bank, meta, pw, pr);
    $display("[%0d] buffer activity: %.4f accesses per payload beat (limit 2 x 1.05 = 2.10)",
             cycle, ratio);
    if (ratio > 2.10) $fatal(1, "buffer activity over 1.05 times the payload minimum");
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    next_tag = 0;
    check_banks = 1'b0;
    rnd_full = 1'b0;
    no_gaps = 1'b0;
    drive_idle();
    flush_expect();
    model_reset();
    $display("tb_kh_buf: pi_en %0d, seed %0d", Cfg.pi_en, seed);
    apply_reset(5);
    test_first_cycle();
    test_write_path(1'b1, 1'b0);
    test_write_path(1'b1, 1'b1);
    test_write_path(1'b0, 1'b0);
    test_read_path(1'b1, 1'b0, 4096);
    test_read_path(1'b1, 1'b0, 1536);
    test_read_path(1'b1, 1'b1, 4096);
    test_read_path(1'b0, 1'b0, 2048);
    test_firmware();
    test_slverr();
    test_caps();
    test_cancel_err_drop();
    test_bad_drain();
    test_free_owner();
    test_error_order();
    test_activity();
    test_fw_bound();
    test_conflict_rate();
    test_fw_alloc_starve();
    test_fw_alloc_race();
    test_axi_inputs();

    // Random traffic with backpressure, errors and firmware
    rnd_fw = 1'b1;
    rnd_err = 1'b1;
    fills_seen = 0;
    random_run(150, 70);
    $display("[%0d] random run with backpressure: ok", cycle);
    check_counts("random");

    // Reset in mid-traffic, then traffic again
    fills_seen = 0;
    fork
      random_run(1000, 80);
      begin
        repeat (3000) @(posedge clk_i);
      end
    join_any
    disable fork;
    apply_reset(3);
    $display("[%0d] reset in mid-traffic", cycle);
    test_first_cycle();
    fills_seen = 0;
    random_run(60, 60);
    check_counts("after reset");

    // Clear in mid-traffic: every slot returns, the epoch moves on
    begin
      logic [ 7:0] ep;
      logic [31:0] st;
      ep = epoch_now();
      fills_seen = 0;
      fork
        random_run(1000, 80);
        repeat (2500) @(posedge clk_i);
      join_any
      disable fork;
      @(negedge clk_i);
      drive_idle();
      clr_i = 1'b1;
      @(negedge clk_i);
      clr_i = 1'b0;
      flush_expect();
      model_reset();
      if (epoch_now() != ep + 8'd1) $fatal(1, "epoch did not move on clear");
      rb_write(RegSlotOp, {ep, 2'b00, 2'd1, 1'b0, 9'd5, 10'd0});
      fw_wait(st);
      if (!st[2]) $fatal(1, "stale allocation after clear not refused");
      check_counts("after clear");
      check_all_free("after clear");
      fills_seen = 0;
      random_run(40, 90);
      $display("[%0d] clear in mid-traffic: ok", cycle);
    end

    if (busy) begin
      repeat (10) @(posedge clk_i);
      if (busy) $fatal(1, "busy_o high with nothing to do");
    end
    $display("tb_kh_buf: %0d fills, %0d port 1 beats, %0d R beats, %0d B, %0d SLVERR", fills_seen,
             p1_beats_seen, r_beats_seen, b_seen, slverr_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule

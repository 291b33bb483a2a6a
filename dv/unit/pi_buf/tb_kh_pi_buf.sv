// kh_pi write side into kh_buf port 0

module tb_kh_pi_buf;
  import kh_pkg::*;

  localparam kh_cfg_t Cfg = kh_pkg::KhCfg;
  localparam int unsigned WatchdogCycles = 200000;
  localparam logic [11:0] RegClassCount = 12'h010;
  localparam logic [11:0] RegSlotStateBase = 12'h200;
  localparam int unsigned StFree = 0;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  // --------------------------------------------------------------------------
  // kh_pi and kh_buf
  // --------------------------------------------------------------------------

  kh_beat_t host_beat;
  logic host_valid;
  logic host_ready;
  kh_beat_t p0_beat;
  logic p0_valid;
  logic p0_ready;
  kh_beat_t rd_unused;
  logic rd_unused_valid;
  logic pi_rd_ready;
  kh_evt_t pi_evt;
  logic pi_evt_valid;
  logic pi_busy;
  kh_slot_fill_t fill;
  logic fill_valid;
  logic fill_ready;
  logic fw_hold;
  logic buf_evt_ready = 1'b1;
  logic chunk_rd_ready;
  kh_beat_t buf_rd_beat;
  logic buf_rd_valid;
  kh_slot_req_t slot_req;
  logic slot_req_valid;
  logic slot_req_ready;
  kh_slot_rsp_t slot_rsp;
  logic slot_rsp_valid;
  bs_req_t bs_req;
  bs_rsp_t bs_rsp;
  kh_evt_t buf_evt;
  logic buf_evt_valid;
  kh_rb_req_t rb_req;
  kh_rb_rsp_t rb_rsp;
  logic buf_irq;
  logic buf_busy;

  kh_pi #(
      .Cfg(Cfg)
  ) u_pi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (1'b0),
      .busy_o         (pi_busy),
      .wr_beat_i      (host_beat),
      .wr_beat_valid_i(host_valid),
      .wr_beat_ready_o(host_ready),
      .wr_beat_o      (p0_beat),
      .wr_beat_valid_o(p0_valid),
      .wr_beat_ready_i(p0_ready),
      .rd_beat_i      ('0),
      .rd_beat_valid_i(1'b0),
      .rd_beat_ready_o(pi_rd_ready),
      .rd_beat_o      (rd_unused),
      .rd_beat_valid_o(rd_unused_valid),
      .rd_beat_ready_i(1'b1),
      .evt_o          (pi_evt),
      .evt_valid_o    (pi_evt_valid),
      .evt_ready_i    (1'b1)
  );

  kh_buf #(
      .Cfg(Cfg)
  ) u_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (1'b0),
      .busy_o          (buf_busy),
      .pm_ctl_i        ('0),
      .cancel_i        ('0),
      .wr_beat_i       (p0_beat),
      .wr_beat_valid_i (p0_valid),
      .wr_beat_ready_o (p0_ready),
      .fill_o          (fill),
      .fill_valid_o    (fill_valid),
      .fill_ready_i    (fill_ready),
      .fw_hold_o       (fw_hold),
      .chunk_rd_i      ('0),
      .chunk_rd_valid_i(1'b0),
      .chunk_rd_ready_o(chunk_rd_ready),
      .rd_beat_o       (buf_rd_beat),
      .rd_beat_valid_o (buf_rd_valid),
      .rd_beat_ready_i (1'b1),
      .slot_req_i      (slot_req),
      .slot_req_valid_i(slot_req_valid),
      .slot_req_ready_o(slot_req_ready),
      .slot_rsp_o      (slot_rsp),
      .slot_rsp_valid_o(slot_rsp_valid),
      .slot_rsp_ready_i(1'b1),
      .bs_req_i        (bs_req),
      .bs_rsp_o        (bs_rsp),
      .evt_o           (buf_evt),
      .evt_valid_o     (buf_evt_valid),
      .evt_ready_i     (buf_evt_ready),
      .rb_req_i        (rb_req),
      .rb_rsp_o        (rb_rsp),
      .irq_o           (buf_irq)
  );

  // --------------------------------------------------------------------------
  // Reference: T10-DIF guard, bit-serial
  // --------------------------------------------------------------------------

  typedef byte unsigned bytes_t[$];

  function automatic logic [15:0] guard_of(const ref bytes_t b, input int off, input int len);
    logic [15:0] c;
    c = '0;
    for (int i = off; i < off + len; i++) begin
      for (int k = 7; k >= 0; k--) begin
        logic fb;
        fb = c[15] ^ b[i][k];
        c  = {c[14:0], 1'b0};
        if (fb) c = c ^ CrcT10DifPoly;
      end
    end
    return c;
  endfunction

  // --------------------------------------------------------------------------
  // Watchdog and monitors
  // --------------------------------------------------------------------------

  longint cycle = 0;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  kh_slot_fill_t fills[$];
  kh_evt_t pi_evts[$];
  int buf_evts = 0;

  always @(posedge clk_i) begin
    if (rst_ni && fill_valid && fill_ready) fills.push_back(fill);
    if (rst_ni && pi_evt_valid) pi_evts.push_back(pi_evt);
    if (rst_ni && buf_evt_valid && buf_evt_ready) buf_evts++;
  end

  always @(negedge clk_i) fill_ready <= ($urandom_range(3) != 0);

  // A host done that kh_dmard would send after the last beat of a firmware
  // chunk must find the hold up until kh_buf's check error has been taken
  bit fw_watch;
  bit fw_done_seen;
  bit fw_evt_taken;
  int fw_gap_cycles;

  always @(posedge clk_i) begin
    if (rst_ni && fw_watch) begin
      if (host_valid && host_ready && host_beat.last) fw_done_seen = 1'b1;
      if (fw_done_seen && !fw_evt_taken) begin
        if (!fw_hold) $fatal(1, "firmware hold low while its check error waits");
        fw_gap_cycles++;
      end
      if (buf_evt_valid && buf_evt_ready) fw_evt_taken = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------

  // Inputs change at the falling edge only
  task automatic host_send(kh_beat_t b);
    @(negedge clk_i);
    while ($urandom_range(3) == 0) @(negedge clk_i);
    host_beat  = b;
    host_valid = 1'b1;
    @(posedge clk_i);
    while (!host_ready) @(posedge clk_i);
    @(negedge clk_i);
    host_valid = 1'b0;
  endtask

  task automatic rb_read(logic [11:0] addr, output logic [31:0] rdata);
    @(negedge clk_i);
    rb_req.valid = 1'b1;
    rb_req.write = 1'b0;
    rb_req.addr  = addr;
    rb_req.wdata = '0;
    rb_req.wstrb = 4'hf;
    @(posedge clk_i);
    while (!rb_rsp.ready) @(posedge clk_i);
    @(negedge clk_i);
    rb_req.valid = 1'b0;
    @(posedge clk_i);
    while (!rb_rsp.rvalid) @(posedge clk_i);
    rdata = rb_rsp.rdata;
    if (rb_rsp.err) $fatal(1, "window read of %03h refused", addr);
  endtask

  task automatic media_free(int slot, int tag);
    @(negedge clk_i);
    slot_req.op = SlotFree;
    slot_req.slot = SlotW'(slot);
    slot_req.tag = TagW'(tag);
    slot_req.has_walker = 1'b0;
    slot_req_valid = 1'b1;
    @(posedge clk_i);
    while (!slot_req_ready) @(posedge clk_i);
    @(negedge clk_i);
    slot_req_valid = 1'b0;
  endtask

  // Send one Write chunk in the extended host format: blocks of data, each
  // followed by its 8 bytes of PI. bad_block < 0 sends every guard right.
  task automatic host_chunk(int tag, int chunk, bit lb4k, int blocks, int bad_block);
    kh_chunk_hdr_t h;
    kh_beat_t b;
    bytes_t data;
    bytes_t host;
    int bs;
    int n;
    logic [15:0] g;
    logic [31:0] ref_tag;
    bs = lb4k ? 4096 : 512;
    ref_tag = 32'(1000 * tag + 8 * chunk);
    for (int i = 0; i < blocks * bs; i++) data.push_back(8'($urandom));
    for (int k = 0; k < blocks; k++) begin
      for (int i = 0; i < bs; i++) host.push_back(data[k*bs+i]);
      g = guard_of(data, k * bs, bs);
      if (k == bad_block) g = g ^ 16'h0100;
      host.push_back(g[15:8]);
      host.push_back(g[7:0]);
      host.push_back(8'h00);
      host.push_back(8'h00);
      for (int i = 3; i >= 0; i--) host.push_back(8'((ref_tag + 32'(k)) >> (8 * i)));
    end
    h = '0;
    h.tag = TagW'(tag);
    h.chunk = ChunkW'(chunk);
    h.last_chunk = 1'b0;
    h.data_bytes = ChunkBytesW'(blocks * bs);
    h.host_bytes = ChunkBytesW'(blocks * (bs + 8));
    h.fmt.lbads_4k = lb4k;
    h.fmt.ms8 = 1'b1;
    h.fmt.pi_type = 2'd1;
    h.prchk = 3'b101;
    h.ref_tag = ref_tag;
    h.app_tag = '0;
    h.app_mask = '0;
    b = '0;
    b.kind = BeatHdr;
    b.data = BeatW'(h);
    host_send(b);
    n = host.size();
    for (int off = 0; off < n; off += 32) begin
      int k;
      k = (n - off > 32) ? 32 : n - off;
      b = '0;
      b.kind = BeatData;
      for (int i = 0; i < k; i++) b.data[8*i+:8] = host[off+i];
      b.bytes = BeatBytesW'(k);
      b.last  = (off + 32 >= n);
      host_send(b);
    end
  endtask

  // Wait until both units have nothing left to do
  task automatic settle();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk_i);
      quiet = (pi_busy || buf_busy || host_valid) ? 0 : quiet + 1;
    end
  endtask

  task automatic write_slots(output int count);
    logic [31:0] v;
    rb_read(RegClassCount, v);
    count = int'(v[15:8]);
  endtask

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------

  // A good chunk, a chunk with a bad guard on its last block, and a good one
  // again, all of one command with cancel_i held low
  task automatic run_format(bit lb4k, int tag);
    int blocks;
    int wr_before;
    int wr_after;
    int n_fills;
    int n_evts;
    logic [31:0] st;
    blocks  = lb4k ? 1 : 8;
    n_fills = fills.size();
    n_evts  = pi_evts.size();
    write_slots(wr_before);

    host_chunk(tag, 0, lb4k, blocks, -1);
    host_chunk(tag, 1, lb4k, blocks, blocks - 1);
    settle();
    if (fills.size() != n_fills + 1)
      $fatal(
          1,
          "%s: %0d fills after a good and a bad chunk, expected 1",
          lb4k ? "4096+8" : "512+8",
          fills.size() - n_fills
      );
    if (fills[n_fills].tag != TagW'(tag) || fills[n_fills].chunk != ChunkW'(0))
      $fatal(
          1,
          "fill for tag %0d chunk %0d, expected tag %0d chunk 0",
          fills[n_fills].tag,
          fills[n_fills].chunk,
          tag
      );
    if (pi_evts.size() != n_evts + 1 || pi_evts[n_evts].kind != EvError ||
        pi_evts[n_evts].status.sc != ScGuardCheck || pi_evts[n_evts].tag != TagW'(tag))
      $fatal(1, "bad guard: no Guard Check event from kh_pi for tag %0d", tag);

    // The failing chunk's slot is free again, only the good chunk holds one
    write_slots(wr_after);
    if (wr_after != wr_before + 1)
      $fatal(1, "write slots %0d after the bad chunk, expected %0d", wr_after, wr_before + 1);
    rb_read(RegSlotStateBase + 12'(4 * int'(fills[n_fills].slot)), st);
    if (st[2:0] != 3'd2) $fatal(1, "handed-off slot %0d not in MEDIA", fills[n_fills].slot);

    // The next chunk of the command is handed on as usual
    host_chunk(tag, 2, lb4k, blocks, -1);
    settle();
    if (fills.size() != n_fills + 2 || fills[n_fills+1].chunk != ChunkW'(2))
      $fatal(1, "good chunk after the bad one not handed on");

    // Free the two handed-off slots as kh_media would
    media_free(int'(fills[n_fills].slot), tag);
    media_free(int'(fills[n_fills+1].slot), tag);
    settle();
    write_slots(wr_after);
    if (wr_after != wr_before) $fatal(1, "write slots %0d after the frees", wr_after);
    if (buf_evts != 0) $fatal(1, "kh_buf raised %0d error events", buf_evts);
    $display("[%0d] %s: bad guard on the last block frees the slot, no fill: ok", cycle,
             lb4k ? "4096+8" : "512+8");
  endtask

  // A one-beat firmware chunk on a slot that is not FW_OWNED: its last beat
  // leaves the host side while the header is still inside kh_pi, so the host
  // done would come before kh_buf has checked the slot. The hold must cover
  // that time and the time the check error waits for its taker.
  task automatic fw_short_chunk(int tag, int slot);
    kh_chunk_hdr_t h;
    kh_beat_t b;
    int n_evts;
    n_evts = buf_evts;
    buf_evt_ready = 1'b0;
    fw_done_seen = 1'b0;
    fw_evt_taken = 1'b0;
    fw_gap_cycles = 0;
    fw_watch = 1'b1;
    h = '0;
    h.tag = TagW'(tag);
    h.fw_slot = 1'b1;
    h.slot = SlotW'(slot);
    h.last_chunk = 1'b1;
    h.data_bytes = ChunkBytesW'(32);
    h.host_bytes = ChunkBytesW'(32);
    b = '0;
    b.kind = BeatHdr;
    b.data = BeatW'(h);
    host_send(b);
    b = '0;
    b.kind = BeatData;
    b.data = {8{32'hc0ffee00 + 32'(tag)}};
    b.bytes = BeatBytesW'(32);
    b.last = 1'b1;
    host_send(b);
    repeat (30) @(posedge clk_i);
    if (!buf_evt_valid || buf_evt.kind != EvError || buf_evt.tag != TagW'(tag) ||
        buf_evt.status.sc != ScInternalError)
      $fatal(1, "no internal-error event for the firmware chunk of tag %0d", tag);
    @(negedge clk_i);
    buf_evt_ready = 1'b1;
    settle();
    fw_watch = 1'b0;
    if (!fw_done_seen || !fw_evt_taken || buf_evts != n_evts + 1)
      $fatal(1, "check error of tag %0d not taken once", tag);
    if (fw_hold) $fatal(1, "firmware hold still up after the chunk");
    $display(
        "[%0d] one-beat firmware chunk: hold kept for %0d cycles after the host side finished: ok",
        cycle, fw_gap_cycles);
    buf_evts = n_evts;
  endtask

  initial begin
    host_valid = 1'b0;
    host_beat = '0;
    slot_req_valid = 1'b0;
    slot_req = '0;
    bs_req = '0;
    rb_req = '0;
    if (!Cfg.pi_en) $fatal(1, "tb_kh_pi_buf needs a build with PI");
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (4) @(negedge clk_i);
    run_format(1'b0, 3);
    run_format(1'b1, 5);
    run_format(1'b0, 7);
    fw_short_chunk(9, 3);
    $display("tb_kh_pi_buf: %0d fills, %0d kh_pi events", fills.size(), pi_evts.size());
    $display("TEST PASSED");
    $finish;
  end

endmodule

// kh_pi unit testbench

module tb_kh_pi;
  import kh_pkg::*;

  localparam int unsigned HdrW = $bits(kh_chunk_hdr_t);
  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned StallCycles = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clr = 1'b0;
  logic busy;

  kh_beat_t wr_in, wr_out, rd_in, rd_out;
  logic wr_in_valid = 1'b0, wr_in_ready, wr_out_valid, wr_out_ready = 1'b0;
  logic rd_in_valid = 1'b0, rd_in_ready, rd_out_valid, rd_out_ready = 1'b0;
  kh_evt_t evt;
  logic evt_valid, evt_ready = 1'b0;

  always #1 clk = ~clk;

  kh_pi #(
      .Cfg(KhCfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clr_i          (clr),
      .busy_o         (busy),
      .wr_beat_i      (wr_in),
      .wr_beat_valid_i(wr_in_valid),
      .wr_beat_ready_o(wr_in_ready),
      .wr_beat_o      (wr_out),
      .wr_beat_valid_o(wr_out_valid),
      .wr_beat_ready_i(wr_out_ready),
      .rd_beat_i      (rd_in),
      .rd_beat_valid_i(rd_in_valid),
      .rd_beat_ready_o(rd_in_ready),
      .rd_beat_o      (rd_out),
      .rd_beat_valid_o(rd_out_valid),
      .rd_beat_ready_i(rd_out_ready),
      .evt_o          (evt),
      .evt_valid_o    (evt_valid),
      .evt_ready_i    (evt_ready)
  );

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  typedef byte unsigned bytes_t[$];

  // Bit-serial T10-DIF CRC, byte by byte, MSB first
  function automatic logic [15:0] crc16(const ref bytes_t b, input int off, input int len);
    logic [15:0] c = '0;
    for (int i = off; i < off + len; i++) begin
      for (int k = 7; k >= 0; k--) begin
        logic fb = c[15] ^ b[i][k];
        c = {c[14:0], 1'b0};
        if (fb) c = c ^ 16'h8bb7;
      end
    end
    return c;
  endfunction

  typedef struct {
    logic [15:0] guard;
    logic [15:0] app;
    logic [31:0] reftag;
  } pi_rec_t;

  typedef struct {
    int tag;
    bit blk4k;
    bit ms8;
    logic [1:0] pi_type;
    bit pract;
    logic [2:0] prchk;
    logic [15:0] app_tag;
    logic [15:0] app_mask;
    logic [31:0] ref_tag;
    int nblk;
  } chunk_cfg_t;

  // Expected output item: an exact beat, or any beats up to a last beat with err
  typedef struct {
    kh_beat_t beat;
    bit loose;
  } exp_t;

  typedef struct {
    int tag;
    logic [7:0] sc;
  } exp_evt_t;

  kh_beat_t wr_in_q[$], rd_in_q[$];
  exp_t wr_exp_q[$], rd_exp_q[$];
  exp_evt_t evt_exp_q[$];

  int unsigned gap_pct = 0;
  int unsigned bp_pct = 0;
  int unsigned evt_bp_pct = 0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  int unsigned n_chunks = 0;
  int unsigned n_errors = 0;
  int unsigned n_beats = 0;
  int unsigned n_wr_beats = 0;
  int unsigned n_rd_beats = 0;
  int tag_next = 0;

  function automatic int blk_bytes(bit blk4k);
    return blk4k ? 4096 : 512;
  endfunction

  function automatic bit gen_mode(chunk_cfg_t c);
    return c.ms8 && c.pract && (c.pi_type != 0);
  endfunction

  // Record bytes in stream order, big-endian fields
  function automatic void put_rec(ref bytes_t b, input pi_rec_t r);
    b.push_back(r.guard[15:8]);
    b.push_back(r.guard[7:0]);
    b.push_back(r.app[15:8]);
    b.push_back(r.app[7:0]);
    b.push_back(r.reftag[31:24]);
    b.push_back(r.reftag[23:16]);
    b.push_back(r.reftag[15:8]);
    b.push_back(r.reftag[7:0]);
  endfunction

  // First failing check of a chunk: 0 none, else the status code
  function automatic logic [7:0] model_check(chunk_cfg_t c, const ref bytes_t data,
                                             const ref pi_rec_t recs[$]);
    int bs = blk_bytes(c.blk4k);
    if (c.pi_type == 0) return 8'h00;
    for (int i = 0; i < c.nblk; i++) begin
      bit esc;
      logic [15:0] g = crc16(data, i * bs, bs);
      if (c.pi_type == 3) esc = (recs[i].app == 16'hffff) && (recs[i].reftag == 32'hffffffff);
      else esc = (recs[i].app == 16'hffff);
      if (esc) continue;
      if (c.prchk[2] && (recs[i].guard != g)) return ScGuardCheck;
      if (c.prchk[1] && (((recs[i].app ^ c.app_tag) & c.app_mask) != 0)) return ScAppTagCheck;
      if (c.prchk[0] && (c.pi_type != 3) && (recs[i].reftag != c.ref_tag + 32'(i)))
        return ScRefTagCheck;
    end
    return 8'h00;
  endfunction

  function automatic kh_beat_t hdr_beat(chunk_cfg_t c, int data_bytes, int host_bytes);
    kh_chunk_hdr_t h;
    kh_beat_t b;
    h = kh_chunk_hdr_t'({$urandom, $urandom, $urandom, $urandom});
    h.tag = TagW'(c.tag);
    h.data_bytes = ChunkBytesW'(data_bytes);
    h.host_bytes = ChunkBytesW'(host_bytes);
    h.fmt.lbads_4k = c.blk4k;
    h.fmt.ms8 = c.ms8;
    h.fmt.pi_type = c.pi_type;
    h.pract = c.pract;
    h.prchk = c.prchk;
    h.ref_tag = c.ref_tag;
    h.app_tag = c.app_tag;
    h.app_mask = c.app_mask;
    h.drop = 1'b0;
    b.kind = BeatHdr;
    for (int i = 0; i < BeatW / 32; i++) b.data[32*i+:32] = $urandom;
    b.data[HdrW-1:0] = h;
    b.bytes = '0;
    b.last = 1'b0;
    b.err = 1'b0;
    return b;
  endfunction

  // Pack bytes into dense beats of one kind
  function automatic void to_beats(ref kh_beat_t q[$], input kh_beat_kind_e kind,
                                   const ref bytes_t b, input bit last_on_end, input bit err);
    int n = b.size();
    for (int off = 0; off < n; off += 32) begin
      kh_beat_t bt;
      int k = (n - off > 32) ? 32 : n - off;
      bt.kind = kind;
      for (int i = 0; i < BeatW / 32; i++) bt.data[32*i+:32] = $urandom;
      for (int i = 0; i < k; i++) bt.data[8*i+:8] = b[off+i];
      bt.bytes = BeatBytesW'(k);
      bt.last  = last_on_end && (off + 32 >= n);
      bt.err   = bt.last && err;
      q.push_back(bt);
    end
  endfunction

  function automatic void push_exact(ref exp_t q[$], input kh_beat_t b);
    exp_t e;
    e.beat  = b;
    e.loose = 1'b0;
    q.push_back(e);
  endfunction

  // Draw records for a chunk: correct, corrupted or escaped
  function automatic void make_recs(chunk_cfg_t c, const ref bytes_t data, ref pi_rec_t recs[$],
                                    input int corrupt_pct, input int escape_pct);
    int bs = blk_bytes(c.blk4k);
    recs.delete();
    for (int i = 0; i < c.nblk; i++) begin
      pi_rec_t r;
      r.guard = crc16(data, i * bs, bs);
      r.app = (c.app_tag & c.app_mask) | (16'($urandom) & ~c.app_mask);
      r.reftag = (c.pi_type == 3) ? 32'($urandom) : c.ref_tag + 32'(i);
      if ($urandom_range(99) < corrupt_pct) begin
        case ($urandom_range(
            3
        ))
          0: r.guard ^= 16'(1 << $urandom_range(15));
          1: r.app ^= 16'(1 << $urandom_range(15));
          2: r.reftag ^= 32'(1 << $urandom_range(31));
          default: begin
            r.guard = 16'($urandom);
            r.app = 16'($urandom);
            r.reftag = $urandom;
          end
        endcase
      end
      if ($urandom_range(99) < escape_pct) begin
        r.app = 16'hffff;
        if ($urandom_range(1) == 0) r.reftag = 32'hffffffff;
        r.guard = 16'($urandom);
      end
      recs.push_back(r);
    end
  endfunction

  // Queue one write-side chunk
  function automatic void add_wr_chunk(chunk_cfg_t c, int corrupt_pct, int escape_pct,
                                       bit truncate);
    int bs = blk_bytes(c.blk4k);
    bytes_t data, host, meta, part;
    pi_rec_t recs[$];
    logic [7:0] sc;
    kh_beat_t hb, in_beats[$];
    for (int i = 0; i < c.nblk * bs; i++) data.push_back(8'($urandom));
    if (gen_mode(c)) begin
      for (int i = 0; i < c.nblk; i++) begin
        pi_rec_t r;
        r.guard = crc16(data, i * bs, bs);
        r.app = c.app_tag;
        r.reftag = (c.pi_type == 3) ? c.ref_tag : c.ref_tag + 32'(i);
        recs.push_back(r);
      end
      host = data;
      sc   = 8'h00;
    end else if (c.ms8) begin
      make_recs(c, data, recs, corrupt_pct, escape_pct);
      for (int i = 0; i < c.nblk; i++) begin
        for (int k = 0; k < bs; k++) host.push_back(data[i*bs+k]);
        put_rec(host, recs[i]);
      end
      sc = model_check(c, data, recs);
    end else begin
      host = data;
      sc   = 8'h00;
    end
    hb = hdr_beat(c, data.size(), host.size());
    wr_in_q.push_back(hb);
    if (!KhCfg.pi_en) begin
      // Without PI the stream passes unchanged, cut or not
      if (truncate) begin
        int cut = $urandom_range(host.size() - 1, 1);
        for (int i = 0; i < cut; i++) part.push_back(host[i]);
        to_beats(in_beats, BeatData, part, 1'b1, 1'b1);
      end else begin
        to_beats(in_beats, BeatData, host, 1'b1, 1'b0);
      end
      push_exact(wr_exp_q, hb);
      foreach (in_beats[i]) begin
        wr_in_q.push_back(in_beats[i]);
        push_exact(wr_exp_q, in_beats[i]);
      end
      return;
    end
    if (truncate) begin
      // Cut the stream at a random byte and mark its last beat bad
      int cut = $urandom_range(host.size() - 1, 1);
      for (int i = 0; i < cut; i++) part.push_back(host[i]);
      to_beats(in_beats, BeatData, part, 1'b1, 1'b1);
      foreach (in_beats[i]) wr_in_q.push_back(in_beats[i]);
      push_exact(wr_exp_q, hb);
      begin
        exp_t e;
        e.beat  = '0;
        e.loose = 1'b1;
        wr_exp_q.push_back(e);
      end
      return;
    end
    to_beats(in_beats, BeatData, host, 1'b1, 1'b0);
    foreach (in_beats[i]) wr_in_q.push_back(in_beats[i]);
    push_exact(wr_exp_q, hb);
    if (!c.ms8) begin
      foreach (in_beats[i]) push_exact(wr_exp_q, in_beats[i]);
      return;
    end
    begin
      kh_beat_t out_beats[$];
      to_beats(out_beats, BeatData, data, 1'b0, 1'b0);
      foreach (recs[i]) put_rec(meta, recs[i]);
      to_beats(out_beats, BeatMeta, meta, 1'b1, sc != 0);
      foreach (out_beats[i]) push_exact(wr_exp_q, out_beats[i]);
    end
    if (sc != 0) begin
      exp_evt_t ev;
      ev.tag = c.tag;
      ev.sc  = sc;
      evt_exp_q.push_back(ev);
      n_errors++;
    end
  endfunction

  // Queue one read-side chunk
  function automatic void add_rd_chunk(chunk_cfg_t c, int corrupt_pct, int escape_pct);
    int bs = blk_bytes(c.blk4k);
    bytes_t data, host, meta;
    pi_rec_t recs[$];
    logic [7:0] sc = 8'h00;
    kh_beat_t hb, beats[$];
    for (int i = 0; i < c.nblk * bs; i++) data.push_back(8'($urandom));
    if (c.ms8) begin
      make_recs(c, data, recs, corrupt_pct, escape_pct);
      sc = model_check(c, data, recs);
      for (int i = 0; i < c.nblk; i++) begin
        for (int k = 0; k < bs; k++) host.push_back(data[i*bs+k]);
        if (!gen_mode(c)) put_rec(host, recs[i]);
      end
      foreach (recs[i]) put_rec(meta, recs[i]);
    end else begin
      host = data;
    end
    hb = hdr_beat(c, data.size(), host.size());
    rd_in_q.push_back(hb);
    if (c.ms8) begin
      to_beats(beats, BeatMeta, meta, 1'b0, 1'b0);
    end
    to_beats(beats, BeatData, data, 1'b1, 1'b0);
    foreach (beats[i]) rd_in_q.push_back(beats[i]);
    push_exact(rd_exp_q, hb);
    if (!KhCfg.pi_en) begin
      foreach (beats[i]) push_exact(rd_exp_q, beats[i]);
      return;
    end
    beats.delete();
    to_beats(beats, BeatData, host, 1'b1, sc != 0);
    foreach (beats[i]) push_exact(rd_exp_q, beats[i]);
    if (sc != 0) begin
      exp_evt_t ev;
      ev.tag = c.tag;
      ev.sc  = sc;
      evt_exp_q.push_back(ev);
      n_errors++;
    end
  endfunction

  function automatic chunk_cfg_t rand_cfg();
    chunk_cfg_t c;
    c.tag = tag_next;
    tag_next = (tag_next + 1) % 512;
    c.blk4k = $urandom_range(1);
    c.ms8 = $urandom_range(3) != 0;
    c.pi_type = 2'($urandom_range(3));
    c.pract = $urandom_range(1);
    c.prchk = 3'($urandom_range(7));
    c.app_tag = 16'($urandom);
    c.app_mask = ($urandom_range(3) == 0) ? 16'($urandom) : 16'hffff;
    c.ref_tag = ($urandom_range(7) == 0) ? 32'hffff_fffc : $urandom;
    c.nblk = c.blk4k ? 1 : (($urandom_range(3) == 0) ? $urandom_range(8, 1) : 8);
    return c;
  endfunction

  // --------------------------------------------------------------------------
  // Drivers and monitors
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
    if (cycle - last_progress > StallCycles) begin
      $fatal(
          1,
          "watchdog: no progress for %0d cycles (wr_in %0d rd_in %0d wr_exp %0d rd_exp %0d evt %0d)",
          StallCycles, wr_in_q.size(), rd_in_q.size(), wr_exp_q.size(), rd_exp_q.size(),
          evt_exp_q.size());
    end
  end

  // Input drivers with random gaps
  logic flush = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_in_valid <= 1'b0;
    end else begin
      if (wr_in_valid && wr_in_ready) begin
        void'(wr_in_q.pop_front());
        last_progress <= cycle;
      end
      if (!wr_in_valid || wr_in_ready) begin
        if (wr_in_q.size() > 0 && ($urandom_range(99) >= gap_pct)) begin
          wr_in_valid <= 1'b1;
          wr_in <= wr_in_q[0];
        end else begin
          wr_in_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_in_valid <= 1'b0;
    end else begin
      if (rd_in_valid && rd_in_ready) begin
        void'(rd_in_q.pop_front());
        last_progress <= cycle;
      end
      if (!rd_in_valid || rd_in_ready) begin
        if (rd_in_q.size() > 0 && ($urandom_range(99) >= gap_pct)) begin
          rd_in_valid <= 1'b1;
          rd_in <= rd_in_q[0];
        end else begin
          rd_in_valid <= 1'b0;
        end
      end
    end
  end

  // Compare one output beat against the expected queue
  task automatic check_out(string side, ref exp_t q[$], input kh_beat_t b);
    exp_t e;
    if (q.size() == 0) $fatal(1, "%s: unexpected beat kind %0d", side, b.kind);
    e = q[0];
    if (e.loose) begin
      if (b.last) begin
        if (!b.err) $fatal(1, "%s: cut chunk ended without err", side);
        void'(q.pop_front());
      end
      return;
    end
    void'(q.pop_front());
    if (b.kind != e.beat.kind || b.bytes != e.beat.bytes || b.last != e.beat.last ||
        b.err != e.beat.err) begin
      $fatal(
          1,
          "%s: beat mismatch: got kind %0d bytes %0d last %0d err %0d, want kind %0d bytes %0d last %0d err %0d",
          side, b.kind, b.bytes, b.last, b.err, e.beat.kind, e.beat.bytes, e.beat.last, e.beat.err);
    end
    if (b.kind == BeatHdr) begin
      if (b.data != e.beat.data) $fatal(1, "%s: header mismatch", side);
    end else begin
      for (int i = 0; i < int'(b.bytes); i++) begin
        if (b.data[8*i+:8] != e.beat.data[8*i+:8]) begin
          $fatal(1, "%s: data mismatch at byte %0d: got %02x want %02x", side, i, b.data[8*i+:8],
                 e.beat.data[8*i+:8]);
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (wr_out_valid && wr_out_ready) begin
        check_out("wr", wr_exp_q, wr_out);
        last_progress <= cycle;
        n_beats++;
        n_wr_beats++;
      end
      if (rd_out_valid && rd_out_ready) begin
        check_out("rd", rd_exp_q, rd_out);
        last_progress <= cycle;
        n_beats++;
        n_rd_beats++;
      end
      if (evt_valid && evt_ready) begin
        int idx;
        idx = -1;
        foreach (evt_exp_q[i]) begin
          if (evt_exp_q[i].tag == int'(evt.tag) && idx < 0) idx = i;
        end
        if (idx < 0) $fatal(1, "unexpected event for tag %0d sc %02x", evt.tag, evt.status.sc);
        if (evt.kind != EvError || evt.status.sct != SctMedia ||
            evt.status.sc != evt_exp_q[idx].sc) begin
          $fatal(1, "event mismatch for tag %0d: kind %0d sct %0d sc %02x, want sc %02x", evt.tag,
                 evt.kind, evt.status.sct, evt.status.sc, evt_exp_q[idx].sc);
        end
        evt_exp_q.delete(idx);
        last_progress <= cycle;
      end
    end
    wr_out_ready <= $urandom_range(99) >= bp_pct;
    rd_out_ready <= $urandom_range(99) >= bp_pct;
    evt_ready <= $urandom_range(99) >= evt_bp_pct;
  end

  // --------------------------------------------------------------------------
  // Sequences
  // --------------------------------------------------------------------------

  task automatic wait_drained(string name);
    while (wr_in_q.size() != 0 || rd_in_q.size() != 0 || wr_exp_q.size() != 0 ||
           rd_exp_q.size() != 0 || evt_exp_q.size() != 0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (wr_out_valid || rd_out_valid || evt_valid) $fatal(1, "%s: output left after drain", name);
    if (busy) $fatal(1, "%s: busy after drain", name);
    $display("[%0t] %s done: %0d chunks, %0d beats, %0d PI errors so far", $time, name, n_chunks,
             n_beats, n_errors);
  endtask

  task automatic add_both(chunk_cfg_t c, int corrupt_pct, int escape_pct);
    chunk_cfg_t r = c;
    add_wr_chunk(c, corrupt_pct, escape_pct, 1'b0);
    r.tag = (c.tag + 256) % 512;
    add_rd_chunk(r, corrupt_pct, escape_pct);
    n_chunks += 2;
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    wr_in_q.delete();
    rd_in_q.delete();
    wr_exp_q.delete();
    rd_exp_q.delete();
    evt_exp_q.delete();
    rst_n = 1'b1;
  endtask

  chunk_cfg_t c;


  initial begin
    bytes_t check_str;
    string  check_text = "123456789";
    // The model's CRC must give the published check value
    for (int i = 0; i < check_text.len(); i++) check_str.push_back(check_text[i]);
    if (crc16(check_str, 0, 9) != 16'hd0db) $fatal(1, "model CRC check value wrong");

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("kh_pi test, pi_en=%0d", KhCfg.pi_en);

    // Every format, good PI, no backpressure
    for (int b4 = 0; b4 < 2; b4++) begin
      for (int ms = 0; ms < 2; ms++) begin
        for (int t = 0; t < 4; t++) begin
          for (int pr = 0; pr < 2; pr++) begin
            c.tag = tag_next++;
            c.blk4k = b4;
            c.ms8 = ms;
            c.pi_type = 2'(t);
            c.pract = pr;
            c.prchk = 3'b111;
            c.app_tag = 16'h1234;
            c.app_mask = 16'hffff;
            c.ref_tag = 32'h1000 * t + 7;
            c.nblk = b4 ? 1 : 8;
            add_both(c, 0, 0);
          end
        end
      end
    end
    wait_drained("formats");

    // Short chunks of 512-byte blocks
    for (int n = 1; n <= 8; n++) begin
      c = rand_cfg();
      c.blk4k = 0;
      c.ms8 = 1;
      c.pi_type = 1;
      c.pract = n[0];
      c.nblk = n;
      add_both(c, 0, 0);
    end
    wait_drained("short chunks");

    // One corrupted field per chunk against each PRCHK bit
    for (int t = 1; t < 4; t++) begin
      for (int f = 0; f < 3; f++) begin
        for (int chk = 0; chk < 8; chk++) begin
          chunk_cfg_t w;
          bytes_t data;
          c.tag = tag_next++;
          c.blk4k = (f == 1);
          c.ms8 = 1;
          c.pi_type = 2'(t);
          c.pract = 0;
          c.prchk = 3'(chk);
          c.app_tag = 16'h0f0f;
          c.app_mask = 16'hffff;
          c.ref_tag = 32'h00ab_cd00;
          c.nblk = c.blk4k ? 1 : 8;
          add_both(c, 100, 0);
        end
      end
    end
    wait_drained("corruptions");

    // Escape values and masked application tags
    for (int i = 0; i < 60; i++) begin
      c = rand_cfg();
      c.ms8 = 1;
      c.pi_type = 2'($urandom_range(3, 1));
      c.pract = 0;
      c.prchk = 3'b111;
      add_both(c, 30, 50);
    end
    wait_drained("escapes");

    // Random traffic with backpressure on every side
    for (int round = 0; round < 4; round++) begin
      gap_pct = 10 * round;
      bp_pct = 20 * round;
      evt_bp_pct = 30 * round;
      for (int i = 0; i < 60; i++) begin
        c = rand_cfg();
        add_both(c, 15, 5);
      end
      wait_drained($sformatf("random round %0d", round));
    end

    // Rate with 512-byte blocks and PI, no gaps and no backpressure
    gap_pct = 0;
    bp_pct = 0;
    evt_bp_pct = 0;
    for (int pr = 0; pr < 2; pr++) begin
      longint unsigned t0, t_wr, t_rd;
      int unsigned wr0, rd0;
      for (int i = 0; i < 40; i++) begin
        c = rand_cfg();
        c.blk4k = 0;
        c.ms8 = 1;
        c.pi_type = 1;
        c.pract = pr;
        c.prchk = 3'b111;
        c.nblk = 8;
        add_both(c, 0, 0);
      end
      t0   = cycle;
      wr0  = n_wr_beats;
      rd0  = n_rd_beats;
      t_wr = 0;
      t_rd = 0;
      while (t_wr == 0 || t_rd == 0) begin
        @(posedge clk);
        if (t_wr == 0 && wr_exp_q.size() == 0) t_wr = cycle;
        if (t_rd == 0 && rd_exp_q.size() == 0) t_rd = cycle;
      end
      $display(
          "rate, PRACT %0d: write side %0d beats in %0d cycles, read side %0d beats in %0d cycles",
          pr, n_wr_beats - wr0, t_wr - t0, n_rd_beats - rd0, t_rd - t0);
      if ((n_wr_beats - wr0) * 100 < 90 * (t_wr - t0) && !pr) $fatal(1, "write side below 90%%");
      if ((n_rd_beats - rd0) * 100 < 90 * (t_rd - t0) && !pr) $fatal(1, "read side below 90%%");
      wait_drained($sformatf("rate PRACT %0d", pr));
    end

    // Write streams cut short by the sender
    gap_pct = 20;
    bp_pct  = 30;
    for (int i = 0; i < 40; i++) begin
      c = rand_cfg();
      add_wr_chunk(c, 10, 0, ($urandom_range(1) == 0));
      n_chunks++;
    end
    wait_drained("cut streams");

    // Reset in mid-traffic, then traffic from the first cycle after reset
    for (int i = 0; i < 30; i++) begin
      c = rand_cfg();
      add_both(c, 15, 5);
    end
    repeat (300 + $urandom_range(200)) @(posedge clk);
    do_reset(3);
    for (int i = 0; i < 30; i++) begin
      c = rand_cfg();
      add_both(c, 15, 5);
    end
    wait_drained("reset in traffic");

    // Clear in mid-traffic
    for (int i = 0; i < 20; i++) begin
      c = rand_cfg();
      add_both(c, 15, 5);
    end
    repeat (200 + $urandom_range(200)) @(posedge clk);
    @(negedge clk);
    clr   = 1'b1;
    flush = 1'b1;
    @(negedge clk);
    clr = 1'b0;
    wr_in_q.delete();
    rd_in_q.delete();
    wr_exp_q.delete();
    rd_exp_q.delete();
    evt_exp_q.delete();
    @(negedge clk);
    flush = 1'b0;
    for (int i = 0; i < 20; i++) begin
      c = rand_cfg();
      add_both(c, 15, 5);
    end
    wait_drained("clear in traffic");

    if (KhCfg.pi_en && n_errors == 0) $fatal(1, "no PI error was exercised");
    $display("%0d chunks, %0d output beats, %0d PI errors", n_chunks, n_beats, n_errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

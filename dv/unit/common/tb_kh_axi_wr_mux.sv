// kh_axi_wr_mux testbench

module tb_kh_axi_wr_mux;

  import kh_pkg::*;

  localparam int unsigned NumClients = 2;
  localparam int unsigned Bursts = 400;
  localparam int unsigned MaxCycles = 80000;

  typedef struct {
    int unsigned        client;
    int unsigned        seq;
    logic [HostIdW-1:0] id;
    logic [HaddrW-1:0]  addr;
    logic [7:0]         len;
    bit                 aw_done;
    bit                 w_done;
  } burst_t;

  logic clk;
  logic rst_n;
  logic bus_master_en;
  axi_wr_req_t [NumClients-1:0] client_req;
  axi_wr_rsp_t [NumClients-1:0] client_rsp;
  axi_wr_req_t host_req;
  axi_wr_rsp_t host_rsp;

  kh_axi_wr_mux #(
      .NumClients(NumClients),
      .req_t     (axi_wr_req_t),
      .rsp_t     (axi_wr_rsp_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bus_master_en_i(bus_master_en),
      .client_req_i   (client_req),
      .client_rsp_o   (client_rsp),
      .host_req_o     (host_req),
      .host_rsp_i     (host_rsp)
  );

  // Client side state
  burst_t plan[NumClients][$];
  int unsigned aw_issued[NumClients];
  int unsigned aw_taken[NumClients];
  int unsigned w_burst[NumClients];
  int unsigned w_beat[NumClients];
  int unsigned w_taken[NumClients];
  int unsigned w_taken_seen[NumClients];
  burst_t waiting_b[NumClients][$];
  int unsigned finished[NumClients];

  // Host side state, in grant order
  burst_t granted[$];
  int unsigned aw_checked;
  int unsigned w_beat_at_host;
  burst_t b_pending[$];
  int unsigned b_sent;
  int unsigned b_sent_seen;
  int unsigned held_back;
  int unsigned w_early;
  int unsigned cycles;
  bit en_before;
  bit aw_valid_before;
  bit aw_taken_before;

  function automatic logic [BeatW-1:0] beat_data(int unsigned client, int unsigned seq,
                                                 int unsigned beat);
    return {8{client[7:0], seq[15:0], beat[7:0]}};
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Plan each client's bursts
  initial begin
    for (int c = 0; c < NumClients; c++) begin
      for (int unsigned k = 0; k < Bursts; k++) begin
        burst_t burst;
        burst.client = c;
        burst.seq = k;
        burst.id = HostIdW'($urandom);
        burst.addr = {$urandom, $urandom};
        burst.len = 8'($urandom_range(3));
        burst.aw_done = 1'b0;
        burst.w_done = 1'b0;
        plan[c].push_back(burst);
      end
    end
  end

  // Drive the clients: AW and W run on their own, each in burst order
  initial begin
    client_req = '0;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      for (int c = 0; c < NumClients; c++) begin
        if (client_req[c].aw_valid && aw_taken[c] == aw_issued[c]) client_req[c].aw_valid = 1'b0;
        if (!client_req[c].aw_valid && aw_issued[c] < Bursts && $urandom_range(99) < 40) begin
          burst_t burst;
          burst = plan[c][aw_issued[c]];
          client_req[c].aw = '0;
          client_req[c].aw.id = burst.id;
          client_req[c].aw.addr = burst.addr;
          client_req[c].aw.len = burst.len;
          client_req[c].aw.size = 3'd5;
          client_req[c].aw.burst = AxiBurstIncr;
          client_req[c].aw_valid = 1'b1;
          aw_issued[c]++;
        end

        // Offer W beats, sometimes before the AW is taken
        if (client_req[c].w_valid && w_taken[c] != w_taken_seen[c]) begin
          client_req[c].w_valid = 1'b0;
          w_taken_seen[c] = w_taken[c];
          if (w_beat[c] == 32'(plan[c][w_burst[c]].len)) begin
            w_beat[c] = 0;
            w_burst[c]++;
          end else begin
            w_beat[c]++;
          end
        end
        if (!client_req[c].w_valid && w_burst[c] < Bursts && $urandom_range(99) < 70) begin
          client_req[c].w.data  = beat_data(c, w_burst[c], w_beat[c]);
          client_req[c].w.strb  = '1;
          client_req[c].w.last  = (w_beat[c] == 32'(plan[c][w_burst[c]].len));
          client_req[c].w_valid = 1'b1;
        end
        client_req[c].b_ready = ($urandom_range(99) < 70);
      end
    end
  end

  // Drive the host side
  initial begin
    host_rsp = '0;
    bus_master_en = 1'b1;
    @(posedge rst_n);
    forever begin
      @(negedge clk);

      // Switch bus mastering off now and then
      if (bus_master_en && $urandom_range(999) < 5) bus_master_en = 1'b0;
      else if (!bus_master_en && $urandom_range(99) < 5) bus_master_en = 1'b1;

      host_rsp.aw_ready = ($urandom_range(99) < 50);
      host_rsp.w_ready  = ($urandom_range(99) < 70);

      // Answer bursts out of order, but in order within one ID
      if (host_rsp.b_valid && b_sent != b_sent_seen) begin
        host_rsp.b_valid = 1'b0;
        b_sent_seen = b_sent;
      end
      if (!host_rsp.b_valid && b_pending.size() != 0 && $urandom_range(99) < 60) begin
        int unsigned pick;
        bit blocked;
        pick = $urandom_range(b_pending.size() - 1);
        blocked = 1'b0;
        for (int unsigned i = 0; i < pick; i++) begin
          if (b_pending[i].id == b_pending[pick].id) blocked = 1'b1;
        end
        if (!blocked) begin
          host_rsp.b.id = b_pending[pick].id;
          host_rsp.b.resp = ($urandom_range(9) == 0) ? AxiRespSlvErr : AxiRespOkay;
          host_rsp.b_valid = 1'b1;
        end
      end
    end
  end

  // Queue a B once a burst has both its AW and its last W beat
  task automatic try_answer(int unsigned index);
    if (granted[index].aw_done && granted[index].w_done) begin
      b_pending.push_back(granted[index]);
      granted.delete(index);
    end
  endtask

  // Check at each edge
  always @(posedge clk) begin
    if (rst_n) begin
      bit new_aw;

      // Grants enter the order list as the clients see them
      for (int c = 0; c < NumClients; c++) begin
        if (client_req[c].aw_valid && client_rsp[c].aw_ready) begin
          burst_t burst;
          burst = plan[c][aw_taken[c]];
          burst.id[7] = 1'(c);
          granted.push_back(burst);
          waiting_b[c].push_back(burst);
          aw_taken[c]++;
        end
        if (client_req[c].w_valid && client_rsp[c].w_ready) w_taken[c]++;
        if (client_req[c].w_valid && !client_rsp[c].w_ready && aw_taken[c] <= w_burst[c]) w_early++;
      end

      // AW leaves in grant order with the client code in AWID[7]
      if (host_req.aw_valid && host_rsp.aw_ready) begin
        int found;
        found = -1;
        foreach (granted[i]) begin
          if (found < 0 && !granted[i].aw_done) found = i;
        end
        if (found < 0) $fatal(1, "kh_axi_wr_mux: AW with no grant");
        if (host_req.aw.id != granted[found].id || host_req.aw.addr != granted[found].addr ||
            host_req.aw.len != granted[found].len)
          $fatal(
              1,
              "kh_axi_wr_mux: AW id %0h addr %0h, expected id %0h addr %0h",
              host_req.aw.id,
              host_req.aw.addr,
              granted[found].id,
              granted[found].addr
          );
        granted[found].aw_done = 1'b1;
        aw_checked++;
        try_answer(found);
      end

      // W beats follow the grant order, one whole burst at a time
      if (host_req.w_valid && host_rsp.w_ready) begin
        int found;
        found = -1;
        foreach (granted[i]) begin
          if (found < 0 && !granted[i].w_done) found = i;
        end
        if (found < 0) $fatal(1, "kh_axi_wr_mux: W beat with no grant");
        if (host_req.w.data != beat_data(
                granted[found].client, granted[found].seq, w_beat_at_host
            ) || host_req.w.last != (w_beat_at_host == 32'(granted[found].len)))
          $fatal(
              1,
              "kh_axi_wr_mux: W beat %0d of client %0d burst %0d is wrong",
              w_beat_at_host,
              granted[found].client,
              granted[found].seq
          );
        if (host_req.w.last) begin
          w_beat_at_host = 0;
          granted[found].w_done = 1'b1;
          try_answer(found);
        end else begin
          w_beat_at_host++;
        end
      end

      // No new AW while bus mastering is off
      new_aw = host_req.aw_valid && (!aw_valid_before || aw_taken_before);
      if (new_aw && !en_before) $fatal(1, "kh_axi_wr_mux: new AW while bus mastering was off");
      if (!bus_master_en && (client_req[0].aw_valid || client_req[1].aw_valid) &&
          (!host_req.aw_valid || host_rsp.aw_ready))
        held_back++;
      en_before = bus_master_en;
      aw_valid_before = host_req.aw_valid;
      aw_taken_before = host_req.aw_valid && host_rsp.aw_ready;

      // Retire a B taken at the port
      if (host_rsp.b_valid && host_req.b_ready) begin
        bit found;
        found = 1'b0;
        foreach (b_pending[i]) begin
          if (!found && b_pending[i].id == host_rsp.b.id) begin
            found = 1'b1;
            b_pending.delete(i);
          end
        end
        b_sent++;
      end

      // Each client gets only its own B
      for (int c = 0; c < NumClients; c++) begin
        if (client_rsp[c].b_valid && client_rsp[c].b.id[7] != 1'(c))
          $fatal(1, "kh_axi_wr_mux: client %0d offered B with code %0d", c, client_rsp[c].b.id[7]);
        if (client_rsp[c].b_valid && client_req[c].b_ready) begin
          int found;
          found = -1;
          foreach (waiting_b[c][i]) begin
            if (found < 0 && waiting_b[c][i].id == client_rsp[c].b.id) found = i;
          end
          if (found < 0) $fatal(1, "kh_axi_wr_mux: B id %0h with no burst", client_rsp[c].b.id);
          waiting_b[c].delete(found);
          finished[c]++;
        end
      end
    end
  end

  // End when every burst has its B
  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < NumClients; c++) begin
      wait (finished[c] == Bursts);
    end
    repeat (5) @(negedge clk);
    if (granted.size() != 0 || b_pending.size() != 0) $fatal(1, "kh_axi_wr_mux: bursts left over");
    if (held_back == 0) $fatal(1, "kh_axi_wr_mux: bus mastering off never held an AW back");
    if (w_early == 0) $fatal(1, "kh_axi_wr_mux: no W beat waited for its AW grant");
    $display("kh_axi_wr_mux: %0d bursts per client, AW held back in %0d cycles, W waited in %0d",
             Bursts, held_back, w_early);
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "watchdog: no finish after %0d cycles", MaxCycles);
  end

endmodule

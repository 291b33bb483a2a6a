// kh_axi_rd_mux testbench

module tb_kh_axi_rd_mux;

  import kh_pkg::*;

  localparam int unsigned NumClients = 3;
  localparam int unsigned Bursts = 400;
  localparam int unsigned MaxCycles = 60000;

  typedef struct {
    logic [HostIdW-1:0] id;
    logic [HaddrW-1:0]  addr;
    logic [7:0]         len;
    int unsigned        beat;
  } burst_t;

  logic clk;
  logic rst_n;
  logic bus_master_en;
  axi_rd_req_t [NumClients-1:0] client_req;
  axi_rd_rsp_t [NumClients-1:0] client_rsp;
  axi_rd_req_t host_req;
  axi_rd_rsp_t host_rsp;

  kh_axi_rd_mux #(
      .NumClients(NumClients),
      .req_t     (axi_rd_req_t),
      .rsp_t     (axi_rd_rsp_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bus_master_en_i(bus_master_en),
      .client_req_i   (client_req),
      .client_rsp_o   (client_rsp),
      .host_req_o     (host_req),
      .host_rsp_i     (host_rsp)
  );

  // Scoreboard
  burst_t sent_ar[NumClients][$];
  burst_t waiting_data[NumClients][$];
  burst_t host_bursts[$];
  int unsigned issued[NumClients];
  int unsigned ar_taken[NumClients];
  int unsigned ar_seen[NumClients];
  int unsigned finished[NumClients];
  int unsigned passed_over[NumClients];
  int unsigned host_beats;
  int unsigned host_beats_seen;
  int unsigned client_beats;
  int unsigned new_ar_blocked;
  int unsigned cycles;
  bit en_before;
  bit ar_valid_before;
  bit ar_taken_before;

  function automatic logic [BeatW-1:0] beat_data(logic [HaddrW-1:0] addr, int unsigned beat);
    return {addr, 32'(beat), {(BeatW - HaddrW - 32) {1'b0}}} ^ {8{32'hA5C3_0F1E}};
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Drive the clients
  initial begin
    client_req = '0;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      for (int c = 0; c < NumClients; c++) begin
        if (client_req[c].ar_valid && ar_taken[c] == issued[c]) begin
          client_req[c].ar_valid = 1'b0;
        end
        if (!client_req[c].ar_valid && issued[c] < Bursts && $urandom_range(99) < 50) begin
          burst_t burst;
          burst.id = HostIdW'($urandom);
          burst.addr = {$urandom, $urandom};
          burst.len = 8'($urandom_range(3));
          burst.beat = 0;
          client_req[c].ar = '0;
          client_req[c].ar.id = burst.id;
          client_req[c].ar.addr = burst.addr;
          client_req[c].ar.len = burst.len;
          client_req[c].ar.size = 3'd5;
          client_req[c].ar.burst = AxiBurstIncr;
          client_req[c].ar_valid = 1'b1;
          sent_ar[c].push_back(burst);
          issued[c]++;
        end
        client_req[c].r_ready = ($urandom_range(99) < 70);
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

      host_rsp.ar_ready = ($urandom_range(99) < 60);

      // Retire the beat taken at the last edge
      if (host_rsp.r_valid && host_beats_seen != host_beats) begin
        host_rsp.r_valid = 1'b0;
        host_beats_seen  = host_beats;
      end

      // Offer a beat of any burst that has no older burst with its ID
      if (!host_rsp.r_valid && host_bursts.size() != 0 && $urandom_range(99) < 80) begin
        int unsigned pick;
        bit blocked;
        pick = $urandom_range(host_bursts.size() - 1);
        blocked = 1'b0;
        for (int unsigned i = 0; i < pick; i++) begin
          if (host_bursts[i].id == host_bursts[pick].id) blocked = 1'b1;
        end
        if (!blocked) begin
          host_rsp.r.id = host_bursts[pick].id;
          host_rsp.r.data = beat_data(host_bursts[pick].addr, host_bursts[pick].beat);
          host_rsp.r.resp = ($urandom_range(9) == 0) ? AxiRespSlvErr : AxiRespOkay;
          host_rsp.r.last = (host_bursts[pick].beat == 32'(host_bursts[pick].len));
          host_rsp.r_valid = 1'b1;
        end
      end
    end
  end

  // Check at each edge
  always @(posedge clk) begin
    if (rst_n) begin
      logic [1:0] code;
      bit new_ar;

      // Round robin: a waiting client is passed over at most NumClients - 1 times
      for (int c = 0; c < NumClients; c++) begin
        if (client_req[c].ar_valid && client_rsp[c].ar_ready) begin
          ar_taken[c]++;
          passed_over[c] = 0;
        end else if (client_req[c].ar_valid && (|ar_grants())) begin
          passed_over[c]++;
          if (passed_over[c] >= NumClients)
            $fatal(1, "kh_axi_rd_mux: client %0d passed over %0d times", c, passed_over[c]);
        end
      end

      // AR leaves with the client code and in client order
      if (host_req.ar_valid && host_rsp.ar_ready) begin
        burst_t expected;
        code = host_req.ar.id[7:6];
        if (32'(code) >= NumClients) $fatal(1, "kh_axi_rd_mux: AR with client code %0d", code);
        if (sent_ar[code].size() == 0)
          $fatal(1, "kh_axi_rd_mux: AR from client %0d not sent", code);
        expected = sent_ar[code].pop_front();
        if (host_req.ar.id[5:0] != expected.id[5:0] || host_req.ar.addr != expected.addr ||
            host_req.ar.len != expected.len)
          $fatal(
              1,
              "kh_axi_rd_mux: AR id %0h addr %0h len %0d, expected id %0h addr %0h len %0d",
              host_req.ar.id,
              host_req.ar.addr,
              host_req.ar.len,
              expected.id,
              expected.addr,
              expected.len
          );
        expected.id[7:6] = code;
        host_bursts.push_back(expected);
        waiting_data[code].push_back(expected);
        ar_seen[code]++;
      end

      // No new AR while bus mastering is off
      new_ar = host_req.ar_valid && (!ar_valid_before || ar_taken_before);
      if (new_ar && !en_before) $fatal(1, "kh_axi_rd_mux: new AR while bus mastering was off");
      if (!bus_master_en && (|ar_requests()) && (!host_req.ar_valid || host_rsp.ar_ready))
        new_ar_blocked++;
      en_before = bus_master_en;
      ar_valid_before = host_req.ar_valid;
      ar_taken_before = host_req.ar_valid && host_rsp.ar_ready;

      // Host side bookkeeping for a beat taken at the port
      if (host_rsp.r_valid && host_req.r_ready) begin
        bit found;
        found = 1'b0;
        foreach (host_bursts[i]) begin
          if (!found && host_bursts[i].id == host_rsp.r.id) begin
            found = 1'b1;
            if (host_rsp.r.last) host_bursts.delete(i);
            else host_bursts[i].beat++;
          end
        end
        host_beats++;
      end

      // Each client gets only its own beats, in order per ID
      for (int c = 0; c < NumClients; c++) begin
        if (client_rsp[c].r_valid && client_rsp[c].r.id[7:6] != 2'(c))
          $fatal(
              1, "kh_axi_rd_mux: client %0d offered R with code %0d", c, client_rsp[c].r.id[7:6]
          );
        if (client_rsp[c].r_valid && client_req[c].r_ready) begin
          int found;
          found = -1;
          foreach (waiting_data[c][i]) begin
            if (found < 0 && waiting_data[c][i].id == client_rsp[c].r.id) found = i;
          end
          if (found < 0) $fatal(1, "kh_axi_rd_mux: R id %0h with no burst", client_rsp[c].r.id);
          if (client_rsp[c].r.data != beat_data(
                  waiting_data[c][found].addr, waiting_data[c][found].beat
              ) || client_rsp[c].r.last !=
                  (waiting_data[c][found].beat == 32'(waiting_data[c][found].len)))
            $fatal(
                1, "kh_axi_rd_mux: client %0d got a wrong beat for id %0h", c, client_rsp[c].r.id
            );
          client_beats++;
          if (client_rsp[c].r.last) begin
            waiting_data[c].delete(found);
            finished[c]++;
          end else begin
            waiting_data[c][found].beat++;
          end
        end
      end
    end
  end

  function automatic logic [NumClients-1:0] ar_requests();
    logic [NumClients-1:0] requests;
    for (int c = 0; c < NumClients; c++) requests[c] = client_req[c].ar_valid;
    return requests;
  endfunction

  function automatic logic [NumClients-1:0] ar_grants();
    logic [NumClients-1:0] grants;
    for (int c = 0; c < NumClients; c++)
    grants[c] = client_req[c].ar_valid && client_rsp[c].ar_ready;
    return grants;
  endfunction

  // End when every burst is back
  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < NumClients; c++) begin
      wait (finished[c] == Bursts);
    end
    repeat (5) @(negedge clk);
    for (int c = 0; c < NumClients; c++) begin
      if (sent_ar[c].size() != 0 || waiting_data[c].size() != 0)
        $fatal(1, "kh_axi_rd_mux: client %0d has bursts left", c);
    end
    if (client_beats != host_beats)
      $fatal(
          1, "kh_axi_rd_mux: %0d beats at the port, %0d at the clients", host_beats, client_beats
      );
    if (new_ar_blocked == 0) $fatal(1, "kh_axi_rd_mux: bus mastering off never held an AR back");
    $display("kh_axi_rd_mux: %0d bursts per client, %0d beats, AR held back in %0d cycles", Bursts,
             host_beats, new_ar_blocked);
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "watchdog: no finish after %0d cycles", MaxCycles);
  end

endmodule

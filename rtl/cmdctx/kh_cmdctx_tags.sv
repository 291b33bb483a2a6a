// Command tag pool

module kh_cmdctx_tags
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Prefetched I/O tag
    output logic            io_valid_o,
    output logic [TagW-1:0] io_tag_o,
    input  logic            io_take_i,
    output logic            io_next_o,

    // Prefetched admin tag
    output logic            adm_valid_o,
    output logic [TagW-1:0] adm_tag_o,
    input  logic            adm_take_i,

    // Tag return from kh_cpl
    input  kh_tag_ret_t tag_ret_i,
    input  logic        tag_ret_valid_i,
    output logic        tag_ret_ready_o,

    // Cancelled Writes and the chunk ends and fills of the host-to-media path
    input  logic            dirty_i,
    input  logic [TagW-1:0] dirty_tag_i,
    input  logic            pi_chunk_in_i,
    input  logic            pi_chunk_out_i,
    input  logic            buf_chunk_out_i,
    input  logic            buf_fill_out_i,
    input  logic            media_fill_out_i,
    input  logic            drain_i,
    output logic            fence_busy_o
);

  // Tags below AdmTags are kept for admin entries, the rest serve I/O
  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned AdmTags = Cfg.admin_tags;
  localparam int unsigned IoTags = NumTags - AdmTags;
  localparam int unsigned IoIdxW = (IoTags > 1) ? $clog2(IoTags) : 1;
  localparam int unsigned AdmIdxW = (AdmTags > 1) ? $clog2(AdmTags) : 1;

  // Chunk ends that kh_pi and port 0, and fills that port 0 and kh_media, can hold at once
  localparam int unsigned CapPi = 4;
  localparam int unsigned CapBuf = 8;
  localparam int unsigned CapFill = 8;
  localparam int unsigned FenceExits = 2 * (CapPi + CapBuf + CapFill);
  localparam int unsigned OccW = 5;

  typedef enum logic [1:0] {
    StepIdle,
    StepPi,
    StepBuf,
    StepFill
  } step_e;

  logic [ IoTags-1:0] io_free_q;
  logic [ IoTags-1:0] io_free_d;
  logic [AdmTags-1:0] adm_free_q;
  logic [AdmTags-1:0] adm_free_d;

  logic [ IoTags-1:0] io_gnt;
  logic [ IoIdxW-1:0] io_gnt_idx;
  logic               io_load;
  logic [AdmTags-1:0] adm_gnt;
  logic [AdmIdxW-1:0] adm_gnt_idx;
  logic               adm_load;

  logic               io_valid_q;
  logic [   TagW-1:0] io_tag_q;
  logic               adm_valid_q;
  logic [   TagW-1:0] adm_tag_q;

  logic               ret;
  logic               ret_adm;

  // Fence of tags whose cancelled Write may still have chunks on the host-to-media path
  logic [ IoTags-1:0] dirty_q;
  logic [ IoTags-1:0] pend_q;
  logic [ IoTags-1:0] batch_q;
  logic [ IoTags-1:0] fence_in;
  logic [ IoTags-1:0] fenced;
  logic [ IoTags-1:0] fence_out;
  logic [ IoIdxW-1:0] ret_idx;
  logic [ IoIdxW-1:0] dirty_idx;
  logic               ret_dirty;
  step_e              step_q;
  logic [   OccW-1:0] occ_pi_q;
  logic [   OccW-1:0] occ_buf_q;
  logic [   OccW-1:0] occ_fill_q;
  logic [   OccW-1:0] left_q;
  logic               pi_dec;
  logic               buf_dec;
  logic               fill_dec;
  logic               seg_exit;
  logic               start;
  logic               finish;

  // Pick free tags round robin, so a returned tag is reused late
  kh_rr_arb #(
      .N(IoTags)
  ) u_io_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (io_free_q),
      .gnt_o    (io_gnt),
      .gnt_idx_o(io_gnt_idx),
      .advance_i(io_load)
  );

  kh_rr_arb #(
      .N(AdmTags)
  ) u_adm_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (adm_free_q),
      .gnt_o    (adm_gnt),
      .gnt_idx_o(adm_gnt_idx),
      .advance_i(adm_load)
  );

  // Refill the prefetch registers
  assign io_load = (|io_free_q) && (!io_valid_q || io_take_i);
  assign adm_load = (|adm_free_q) && (!adm_valid_q || adm_take_i);

  // Accept returns at once
  assign tag_ret_ready_o = !clr_i;
  assign ret = tag_ret_valid_i && tag_ret_ready_o;
  assign ret_adm = (32'(tag_ret_i.tag) < AdmTags);

  // Send a returned tag through the fence if its cancelled Write may have left fills behind
  assign ret_idx = IoIdxW'(32'(tag_ret_i.tag) - AdmTags);
  assign dirty_idx = IoIdxW'(32'(dirty_tag_i) - AdmTags);
  assign ret_dirty = ret && !ret_adm && dirty_q[ret_idx];

  always_comb begin
    fence_in = '0;
    if (ret_dirty) fence_in[ret_idx] = 1'b1;
  end

  assign fence_out = finish ? batch_q : '0;

  // Update free vectors
  always_comb begin
    io_free_d  = io_free_q | fence_out;
    adm_free_d = adm_free_q;
    if (io_load) begin
      io_free_d = io_free_d & ~io_gnt;
    end
    if (adm_load) begin
      adm_free_d = adm_free_d & ~adm_gnt;
    end
    if (ret && ret_adm) begin
      adm_free_d[AdmIdxW'(tag_ret_i.tag)] = 1'b1;
    end
    if (ret && !ret_adm && !ret_dirty) begin
      io_free_d[ret_idx] = 1'b1;
    end
  end

  // Count chunk ends in kh_pi and port 0, and fills between port 0 and kh_media's fill queue head
  // In a drain the unit's clock may stop while the path still moves, so a count
  // can miss an entry there. Exits are then ignored at zero, and the clear that
  // ends every drain zeroes the counts with the path.
  assign pi_dec = pi_chunk_out_i && (occ_pi_q != '0);
  assign buf_dec = buf_chunk_out_i && (occ_buf_q != '0);
  assign fill_dec = media_fill_out_i && (occ_fill_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_pi_q   <= '0;
      occ_buf_q  <= '0;
      occ_fill_q <= '0;
    end else if (clr_i) begin
      occ_pi_q   <= '0;
      occ_buf_q  <= '0;
      occ_fill_q <= '0;
    end else begin
      occ_pi_q   <= occ_pi_q + OccW'(pi_chunk_in_i) - OccW'(pi_dec);
      occ_buf_q  <= occ_buf_q + OccW'(pi_chunk_out_i) - OccW'(buf_dec);
      occ_fill_q <= occ_fill_q + OccW'(buf_fill_out_i) - OccW'(fill_dec);
    end
  end

  // Exit of the segment that the batch waits on
  always_comb begin
    unique case (step_q)
      StepPi:   seg_exit = pi_dec;
      StepBuf:  seg_exit = buf_dec;
      StepFill: seg_exit = fill_dec;
      default:  seg_exit = 1'b0;
    endcase
  end

  // Move a batch of fenced tags through kh_pi, port 0 and the fill path
  // Each step loads the segment's count, less its exit of the same cycle, and
  // waits for that many exits. A step moves on in the cycle after its count
  // reached zero, so that an item that left the segment before is already in
  // the count of the next one. Arrivals wait in the pending vector for the
  // next batch.
  assign start = (step_q == StepIdle) && ((pend_q | fence_in) != '0);
  assign finish = (step_q == StepFill) && (left_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= '0;
      pend_q  <= '0;
      batch_q <= '0;
      step_q  <= StepIdle;
      left_q  <= '0;
    end else if (clr_i) begin
      dirty_q <= '0;
      pend_q  <= '0;
      batch_q <= '0;
      step_q  <= StepIdle;
      left_q  <= '0;
    end else begin
      if (ret_dirty) dirty_q[ret_idx] <= 1'b0;
      if (dirty_i) dirty_q[dirty_idx] <= 1'b1;
      unique case (step_q)
        StepIdle: begin
          pend_q <= start ? '0 : pend_q | fence_in;
          if (start) begin
            batch_q <= pend_q | fence_in;
            step_q  <= StepPi;
            left_q  <= occ_pi_q - OccW'(pi_dec);
          end
        end
        StepPi: begin
          pend_q <= pend_q | fence_in;
          if (left_q == '0) begin
            step_q <= StepBuf;
            left_q <= occ_buf_q - OccW'(buf_dec);
          end else begin
            left_q <= left_q - OccW'(seg_exit);
          end
        end
        StepBuf: begin
          pend_q <= pend_q | fence_in;
          if (left_q == '0) begin
            step_q <= StepFill;
            left_q <= occ_fill_q - OccW'(fill_dec);
          end else begin
            left_q <= left_q - OccW'(seg_exit);
          end
        end
        default: begin
          pend_q <= pend_q | fence_in;
          if (finish) begin
            batch_q <= '0;
            step_q  <= StepIdle;
          end else begin
            left_q <= left_q - OccW'(seg_exit);
          end
        end
      endcase
    end
  end

  assign fenced = pend_q | batch_q;
  assign fence_busy_o = (step_q != StepIdle) || (pend_q != '0) || (occ_pi_q != '0) ||
      (occ_buf_q != '0) || (occ_fill_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_free_q   <= '1;
      adm_free_q  <= '1;
      io_valid_q  <= 1'b0;
      adm_valid_q <= 1'b0;
    end else if (clr_i) begin
      io_free_q   <= '1;
      adm_free_q  <= '1;
      io_valid_q  <= 1'b0;
      adm_valid_q <= 1'b0;
    end else begin
      io_free_q  <= io_free_d;
      adm_free_q <= adm_free_d;
      if (!io_valid_q || io_take_i) begin
        io_valid_q <= io_load;
      end
      if (!adm_valid_q || adm_take_i) begin
        adm_valid_q <= adm_load;
      end
    end
  end

  // Prefetched tag values
  always_ff @(posedge clk_i) begin
    if (io_load) begin
      io_tag_q <= TagW'(32'(io_gnt_idx) + AdmTags);
    end
    if (adm_load) begin
      adm_tag_q <= TagW'(adm_gnt_idx);
    end
  end

  // The SQID of a return is kh_sqarb's
  logic unused_sqid;
  assign unused_sqid = ^tag_ret_i.sqid;

  assign io_valid_o  = io_valid_q;
  assign io_tag_o    = io_tag_q;

  // An I/O tag is offered in the next cycle
  assign io_next_o   = !clr_i && (io_load || (io_valid_q && !io_take_i));
  assign adm_valid_o = adm_valid_q;
  assign adm_tag_o   = adm_tag_q;

`ifndef SYNTHESIS
  // The next-cycle flag matches the offer
  assert property (@(posedge clk_i) disable iff (!rst_ni) io_next_o |=> io_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !io_next_o |=> !io_valid_o);

  // A tag is taken only while offered
  assert property (@(posedge clk_i) disable iff (!rst_ni) io_take_i |-> io_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) adm_take_i |-> adm_valid_o);

  // A returned tag was in use
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    ret && ret_adm |-> !adm_free_q[AdmIdxW'(tag_ret_i.tag)] &&
                       !(adm_valid_q && adm_tag_q == tag_ret_i.tag));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    ret && !ret_adm |-> !io_free_q[IoIdxW'(32'(tag_ret_i.tag) - AdmTags)] &&
                        !(io_valid_q && io_tag_q == tag_ret_i.tag));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret |-> (32'(tag_ret_i.tag) < NumTags));

  // A fenced tag is neither free nor offered, and only I/O tags are marked
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fenced & io_free_q) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    io_valid_o |-> !fenced[IoIdxW'(32'(io_tag_o) - AdmTags)]);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    ret && !ret_adm |-> !fenced[ret_idx]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dirty_i |-> (32'(dirty_tag_i) >= AdmTags) && (32'(dirty_tag_i) < NumTags));

  // Prefetched tags are of their kind
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    io_valid_o |-> (32'(io_tag_o) >= AdmTags) && (32'(io_tag_o) < NumTags));
  assert property (@(posedge clk_i) disable iff (!rst_ni) adm_valid_o |-> (32'(adm_tag_o) < AdmTags));

  // Offered tag stays until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    io_valid_o && !io_take_i |=> io_valid_o && $stable(
      io_tag_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    adm_valid_o && !adm_take_i |=> adm_valid_o && $stable(
      adm_tag_o
  ));
`endif

  // --------------------------------------------------------------------------
  // Tag pool twins of the formal proof
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // An offered tag is not also in the free vector
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    io_valid_q |-> !io_free_q[IoIdxW'(32'(io_tag_q) - AdmTags)]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    adm_valid_q |-> !adm_free_q[AdmIdxW'(adm_tag_q)]);

  // A free tag is offered in the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    (|io_free_q) && !io_valid_q |=> io_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    (|adm_free_q) && !adm_valid_q |=> adm_valid_q);

  // A tag is pending or in the batch, never both
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pend_q & batch_q) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (step_q == StepIdle) == (batch_q == '0));

  // A marked return enters the fence and stays there until its batch finishes
  for (genvar t = 0; t < IoTags; t++) begin : g_fence_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      ret_dirty && ret_idx == IoIdxW'(t) |=> fenced[t]);
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      fenced[t] && !(finish && batch_q[t]) |=> fenced[t]);
  end

  // Counts stay within what the path can hold, and outside a drain no exit finds its count at zero
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(occ_pi_q) <= CapPi && 32'(occ_buf_q) <= CapBuf && 32'(occ_fill_q) <= CapFill);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i || drain_i)
    pi_chunk_out_i |-> occ_pi_q != '0)
  else $error("chunk end left kh_pi with none counted");
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i || drain_i)
    buf_chunk_out_i |-> occ_buf_q != '0)
  else $error("chunk end left port 0 with none counted");
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i || drain_i)
    media_fill_out_i |-> occ_fill_q != '0)
  else $error("fill left kh_media with none counted");
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_fill_out_i |-> buf_chunk_out_i);

  // Bound the wait of a fenced tag in exits of the segments it waits on
  // A tag waits for at most the batch ahead and its own, and each batch for at
  // most the three counts it loads. Step moves add four cycles per batch.
  int unsigned wait_exits[IoTags];
  int unsigned wait_moves[IoTags];
  longint unsigned wait_start[IoTags];
  longint unsigned cycle_count;
  int unsigned max_exits;
  longint unsigned max_cycles;
  int unsigned fenced_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_exits <= 0;
      max_cycles <= 0;
      fenced_count <= 0;
      cycle_count <= 0;
      for (int t = 0; t < IoTags; t++) begin
        wait_exits[t] <= 0;
        wait_moves[t] <= 0;
      end
    end else begin
      cycle_count <= cycle_count + 1;
      if (ret_dirty && !clr_i) fenced_count <= fenced_count + 1;
      for (int t = 0; t < IoTags; t++) begin
        if (fence_in[t] || clr_i) begin
          wait_exits[t] <= 0;
          wait_moves[t] <= 0;
          wait_start[t] <= cycle_count;
        end else if (fenced[t]) begin
          wait_exits[t] <= wait_exits[t] + 32'(seg_exit && left_q != '0);
          wait_moves[t] <= wait_moves[t] + 32'((step_q == StepIdle) || left_q == '0);
          if (finish && batch_q[t] && wait_exits[t] > max_exits) max_exits <= wait_exits[t];
          if (finish && batch_q[t] && cycle_count - wait_start[t] > max_cycles) begin
            max_cycles <= cycle_count - wait_start[t];
          end
        end
      end
    end
  end

  // Report the longest fence of the run
  final begin
    if (fenced_count != 0) begin
      $display("kh_cmdctx_tags: %0d tags fenced, longest fence %0d exits and %0d cycles", fenced_count,
               max_exits, max_cycles);
    end
  end

  for (genvar t = 0; t < IoTags; t++) begin : g_bound_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      fenced[t] |-> wait_exits[t] <= FenceExits && wait_moves[t] <= 8)
    else $error("fenced tag %0d waited %0d exits and %0d moves", t + AdmTags, wait_exits[t],
                wait_moves[t]);
  end
`endif

endmodule

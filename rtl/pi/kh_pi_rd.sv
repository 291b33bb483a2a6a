// PI read side

module kh_pi_rd
  import kh_pkg::*;
#(
    parameter type beat_t = kh_pkg::kh_beat_t,
    parameter type evt_t  = kh_pkg::kh_evt_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  clr_i,
    input  beat_t in_i,
    input  logic  in_valid_i,
    output logic  in_ready_o,
    output beat_t out_o,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output evt_t  evt_o,
    output logic  evt_valid_o,
    input  logic  evt_ready_i,
    input  logic  evt_held_i,
    output logic  busy_o
);

  localparam int unsigned Lanes = BeatBytes / 8;
  localparam int unsigned MaxRec = 8;
  localparam int unsigned PushMax = Lanes + 1;
  localparam int unsigned PackCap = 8;
  localparam int unsigned CntW = $clog2(PackCap + 1);
  localparam int unsigned HdrW = $bits(kh_chunk_hdr_t);
  localparam logic [1:0] PiType3 = 2'd3;

  typedef enum logic [1:0] {
    StIdle,
    StPass,
    StBody
  } state_e;

  state_e                            st_q;
  logic                              ready_q;
  kh_chunk_hdr_t                     in_hdr;
  logic                              merge_q;
  logic          [   TagW-1:0]       tag_q;
  logic          [        1:0]       pi_type_q;
  logic          [        2:0]       prchk_q;
  logic          [       15:0]       app_tag_q;
  logic          [       15:0]       app_mask_q;
  logic                              pi_on_q;
  logic                              blk4k_q;

  // Output candidate
  beat_t                             cand;
  logic                              cand_valid;
  logic                              skid_ready;
  logic                              push_out;
  logic                              in_take;
  logic                              data_take;
  logic                              meta_take;

  // Packer
  logic                              pack_push;
  logic          [        2:0]       push_n;
  logic          [PushMax-1:0][63:0] push_data;
  logic                              pack_pop;
  logic          [  Lanes-1:0][63:0] pack_data;
  logic          [   CntW-1:0]       pack_cnt;
  logic          [   CntW-1:0]       cnt_after_pop;
  logic                              final_beat;

  // Records and guard
  logic          [ MaxRec-1:0][63:0] rec_q;
  logic          [        1:0]       mi_q;
  logic          [        3:0]       rin_q;
  logic          [        2:0]       blk_q;
  logic          [        6:0]       bcnt_q;
  logic                              blk_end;
  logic          [       15:0]       crc_q;
  logic          [       15:0]       crc_next;
  logic                              guard_valid_q;
  logic          [       15:0]       guard_q;
  logic          [        2:0]       guard_blk_q;
  logic          [       31:0]       ref_run_q;
  logic                              guard_fail;
  logic                              app_fail;
  logic                              ref_fail;

  // Chunk end
  logic                              in_done_q;
  logic                              pi_err_q;
  logic          [        7:0]       err_sc_q;

  logic                              unused_hdr;

  // Decode the chunk header
  assign in_hdr = kh_chunk_hdr_t'(in_i.data[HdrW-1:0]);
  assign unused_hdr = ^{in_hdr.walker, in_hdr.chunk, in_hdr.last_chunk, in_hdr.slot, in_hdr.fw_slot,
                        in_hdr.to_host, in_hdr.data_bytes, in_hdr.host_bytes, in_hdr.fmt.pi_first,
                        in_hdr.drop};

  // Leave reset before taking anything
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Output candidate per state
  assign blk_end = (bcnt_q == (blk4k_q ? 7'd127 : 7'd15));
  assign cnt_after_pop = pack_cnt - (pack_pop ? ((pack_cnt > CntW'(4)) ? CntW'(4) : pack_cnt) : '0);
  assign final_beat = in_done_q && (pack_cnt <= CntW'(4));

  always_comb begin
    cand       = in_i;
    cand_valid = 1'b0;
    in_take    = 1'b0;
    data_take  = 1'b0;
    meta_take  = 1'b0;
    pack_pop   = 1'b0;
    case (st_q)
      StIdle, StPass: begin
        cand       = in_i;
        cand_valid = in_valid_i && ready_q && !clr_i;
        in_take    = cand_valid && skid_ready;
      end
      default: begin
        cand.kind = BeatData;
        cand.data = pack_data;
        cand.bytes = (pack_cnt >= CntW'(4)) ? BeatBytesW'(BeatBytes) :
                                              BeatBytesW'({pack_cnt, 3'b000});
        cand.last = final_beat;
        cand.err = final_beat && pi_err_q;
        cand_valid = final_beat ? ((pack_cnt != '0) && !guard_valid_q) : (pack_cnt >= CntW'(4));
        pack_pop = cand_valid && skid_ready;
        meta_take = in_valid_i && ready_q && !clr_i && !in_done_q && (in_i.kind == BeatMeta);
        data_take  = in_valid_i && ready_q && !clr_i && !in_done_q && (in_i.kind == BeatData) &&
            (cnt_after_pop <= CntW'(PackCap - PushMax));
        in_take = meta_take || data_take;
      end
    endcase
  end

  assign push_out = cand_valid && skid_ready;

  // Append data and, after each block, its record
  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      push_data[j] = in_i.data[64*j+:64];
    end
    push_data[Lanes] = rec_q[blk_q];
  end

  assign pack_push = data_take;
  assign push_n = (merge_q && blk_end) ? 3'(PushMax) : 3'(Lanes);

  kh_pi_pack #(
      .InMax(PushMax),
      .Cap  (PackCap)
  ) u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .push_i     (pack_push),
      .push_n_i   (push_n),
      .push_data_i(push_data),
      .pop_i      (pack_pop),
      .out_data_o (pack_data),
      .cnt_o      (pack_cnt)
  );

  // Chunk state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q      <= StIdle;
      merge_q   <= 1'b0;
      pi_on_q   <= 1'b0;
      blk4k_q   <= 1'b0;
      mi_q      <= '0;
      rin_q     <= '0;
      blk_q     <= '0;
      bcnt_q    <= '0;
      in_done_q <= 1'b0;
    end else if (clr_i) begin
      st_q      <= StIdle;
      merge_q   <= 1'b0;
      pi_on_q   <= 1'b0;
      blk4k_q   <= 1'b0;
      mi_q      <= '0;
      rin_q     <= '0;
      blk_q     <= '0;
      bcnt_q    <= '0;
      in_done_q <= 1'b0;
    end else begin
      case (st_q)
        StIdle: begin
          if (in_take) begin
            st_q      <= in_hdr.fmt.ms8 ? StBody : StPass;
            merge_q   <= !(in_hdr.pract && (in_hdr.fmt.pi_type != '0));
            pi_on_q   <= in_hdr.fmt.pi_type != '0;
            blk4k_q   <= in_hdr.fmt.lbads_4k;
            mi_q      <= '0;
            rin_q     <= '0;
            blk_q     <= '0;
            bcnt_q    <= '0;
            in_done_q <= 1'b0;
          end
        end
        StPass: begin
          if (in_take && in_i.last) begin
            st_q <= StIdle;
          end
        end
        default: begin
          if (meta_take) begin
            mi_q  <= mi_q + 2'd1;
            rin_q <= rin_q + 4'(in_i.bytes >> 3);
          end
          if (data_take) begin
            if (blk_end) begin
              bcnt_q <= '0;
              blk_q  <= blk_q + 3'd1;
            end else begin
              bcnt_q <= bcnt_q + 7'd1;
            end
            if (in_i.last) begin
              in_done_q <= 1'b1;
            end
          end
          if (push_out && final_beat) begin
            st_q <= StIdle;
          end
        end
      endcase
    end
  end

  // Header fields
  always_ff @(posedge clk_i) begin
    if ((st_q == StIdle) && in_take) begin
      tag_q      <= in_hdr.tag;
      pi_type_q  <= in_hdr.fmt.pi_type;
      prchk_q    <= in_hdr.prchk;
      app_tag_q  <= in_hdr.app_tag;
      app_mask_q <= in_hdr.app_mask;
    end
  end

  // Store records from metadata beats
  for (genvar r = 0; r < MaxRec; r++) begin : g_rec
    always_ff @(posedge clk_i) begin
      if (meta_take && (mi_q[0] == 1'(r / Lanes)) && (32'(r % Lanes) < 32'(in_i.bytes >> 3))) begin
        rec_q[r] <= in_i.data[64*(r%Lanes)+:64];
      end
    end
  end

  // Guard over buffer data beats
  kh_pi_crc u_crc (
      .crc_i (crc_q & {16{bcnt_q != '0}}),
      .data_i(in_i.data),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk_i) begin
    if (data_take && pi_on_q) begin
      crc_q <= crc_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_valid_q <= 1'b0;
    end else if (clr_i) begin
      guard_valid_q <= 1'b0;
    end else begin
      guard_valid_q <= data_take && blk_end && pi_on_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_take && blk_end && pi_on_q) begin
      guard_q     <= crc_next;
      guard_blk_q <= blk_q;
    end
  end

  // Check one record per block
  kh_pi_chk u_chk (
      .record_i    (rec_q[guard_blk_q]),
      .guard_i     (guard_q),
      .pi_type_i   (pi_type_q),
      .prchk_i     (prchk_q),
      .app_tag_i   (app_tag_q),
      .app_mask_i  (app_mask_q),
      .ref_tag_i   (ref_run_q),
      .guard_fail_o(guard_fail),
      .app_fail_o  (app_fail),
      .ref_fail_o  (ref_fail)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pi_err_q <= 1'b0;
      err_sc_q <= '0;
    end else if (clr_i) begin
      pi_err_q <= 1'b0;
      err_sc_q <= '0;
    end else if ((st_q == StIdle) && in_take) begin
      pi_err_q <= 1'b0;
      err_sc_q <= '0;
    end else if (guard_valid_q && !pi_err_q && (guard_fail || app_fail || ref_fail)) begin
      pi_err_q <= 1'b1;
      err_sc_q <= guard_fail ? ScGuardCheck : (app_fail ? ScAppTagCheck : ScRefTagCheck);
    end
  end

  always_ff @(posedge clk_i) begin
    if ((st_q == StIdle) && in_take) begin
      ref_run_q <= in_hdr.ref_tag;
    end else if (guard_valid_q && (pi_type_q != PiType3)) begin
      ref_run_q <= ref_run_q + 32'd1;
    end
  end

  // Output stage
  kh_pi_out #(
      .beat_t(beat_t),
      .evt_t (evt_t)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .active_i    (st_q != StIdle),
      .cand_i      (cand),
      .cand_valid_i(cand_valid),
      .cand_ready_o(skid_ready),
      .fail_i      ((st_q == StBody) && final_beat && pi_err_q),
      .tag_i       (tag_q),
      .err_sc_i    (err_sc_q),
      .held_i      (evt_held_i),
      .out_o       (out_o),
      .out_valid_o (out_valid_o),
      .out_ready_i (out_ready_i),
      .evt_o       (evt_o),
      .evt_valid_o (evt_valid_o),
      .evt_ready_i (evt_ready_i),
      .busy_o      (busy_o)
  );

  assign in_ready_o = in_take;

`ifndef SYNTHESIS
  // A chunk opens with its header, metadata beats come before data
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (st_q == StIdle) && in_valid_i |-> in_i.kind == BeatHdr);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    meta_take |-> (blk_q == '0) && (bcnt_q == '0) && (rin_q < 4'(MaxRec)));

  // Buffer data is block aligned
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_take |-> in_i.bytes == BeatBytesW'(BeatBytes));

  // Every block has its record
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_take && blk_end |-> 4'(blk_q) < rin_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_take && in_i.last |-> blk_end && (4'(blk_q) + 4'd1 == rin_q));
`endif

endmodule

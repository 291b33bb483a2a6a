// PI write side

module kh_pi_wr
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
  localparam int unsigned PackCap = 8;
  localparam int unsigned CntW = $clog2(PackCap + 1);
  localparam int unsigned HdrW = $bits(kh_chunk_hdr_t);
  localparam logic [1:0] PiType3 = 2'd3;

  typedef enum logic [1:0] {
    StIdle,
    StPass,
    StBody,
    StMeta
  } state_e;

  state_e                           st_q;
  logic                             ready_q;
  kh_chunk_hdr_t                    in_hdr;
  logic                             gen_q;
  logic          [  TagW-1:0]       tag_q;
  logic          [       1:0]       pi_type_q;
  logic          [       2:0]       prchk_q;
  logic          [      15:0]       app_tag_q;
  logic          [      15:0]       app_mask_q;
  logic                             pi_on_q;
  logic                             blk4k_q;

  // Output candidate
  beat_t                            cand;
  logic                             cand_valid;
  logic                             skid_ready;
  logic                             push_out;
  logic                             in_take;

  // Lane split
  logic          [       2:0]       in_nq;
  logic          [       9:0]       data_qw;
  logic          [       9:0]       pos_q;
  logic          [       9:0]       rec_off;
  logic                             has_rec;
  logic          [       1:0]       rec_lane;
  logic          [       2:0]       n_data;
  logic          [ Lanes-1:0][63:0] lane;
  logic          [ Lanes-1:0][63:0] compact;

  // Packer
  logic                             pack_push;
  logic                             pack_pop;
  logic          [ Lanes-1:0][63:0] pack_data;
  logic          [  CntW-1:0]       pack_cnt;
  logic          [  CntW-1:0]       cnt_after_pop;

  // Records and guard
  logic          [MaxRec-1:0][63:0] rec_q;
  logic          [       3:0]       rin_q;
  logic          [       3:0]       blk_out_q;
  logic          [       6:0]       bcnt_q;
  logic          [       6:0]       bcnt_last;
  logic          [      15:0]       crc_q;
  logic          [      15:0]       crc_next;
  logic                             guard_valid_q;
  logic          [      15:0]       guard_q;
  logic          [       2:0]       guard_blk_q;
  logic          [      31:0]       ref_run_q;
  logic                             guard_fail;
  logic                             app_fail;
  logic                             ref_fail;
  logic          [      63:0]       gen_rec;
  logic                             chk_fire;

  // Chunk end
  logic                             in_done_q;
  logic                             in_err_q;
  logic                             pi_err_q;
  logic          [       7:0]       err_sc_q;
  logic          [       1:0]       mj_q;
  logic          [       3:0]       nrec;
  logic          [       1:0]       mj_last;
  logic          [       3:0]       meta_rem;
  logic                             meta_final;
  logic                             meta_go;
  logic                             post_evt;

  logic                             unused_hdr;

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

  // Split lanes into data and record
  assign in_nq = 3'((7'(in_i.bytes) + 7'd7) >> 3);
  assign data_qw = blk4k_q ? 10'd512 : 10'd64;
  assign rec_off = data_qw - pos_q;
  assign has_rec = !gen_q && (rec_off < 10'(in_nq));
  assign rec_lane = rec_off[1:0];
  assign n_data = in_nq - 3'(has_rec);

  for (genvar i = 0; i < Lanes; i++) begin : g_lane
    assign lane[i] = in_i.data[64*i+:64];
  end

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      compact[j] = lane[j];
      if (has_rec && (j >= int'(rec_lane))) begin
        compact[j] = (j + 1 < Lanes) ? lane[(j+1)%Lanes] : '0;
      end
    end
  end

  // Output candidate per state
  assign cnt_after_pop = pack_cnt - (pack_pop ? ((pack_cnt > CntW'(4)) ? CntW'(4) : pack_cnt) : '0);
  assign nrec = gen_q ? blk_out_q : rin_q;
  assign mj_last = (nrec == '0) ? 2'd0 : 2'((nrec - 4'd1) >> 2);
  assign meta_rem = nrec - {mj_q, 2'b00};
  assign meta_final = (mj_q == mj_last);
  assign post_evt = pi_err_q && !in_err_q;

  always_comb begin
    cand       = in_i;
    cand_valid = 1'b0;
    in_take    = 1'b0;
    pack_pop   = 1'b0;
    case (st_q)
      StIdle, StPass: begin
        cand       = in_i;
        cand_valid = in_valid_i && ready_q && !clr_i;
        in_take    = cand_valid && skid_ready;
      end
      StBody: begin
        cand.kind = BeatData;
        cand.data = pack_data;
        cand.bytes = (pack_cnt >= CntW'(4)) ? BeatBytesW'(BeatBytes) :
                                              BeatBytesW'({pack_cnt, 3'b000});
        cand.last = 1'b0;
        cand.err = 1'b0;
        cand_valid = (pack_cnt >= CntW'(4)) || (in_done_q && (pack_cnt != '0));
        pack_pop = cand_valid && skid_ready;
        in_take = in_valid_i && ready_q && !clr_i && !in_done_q && (cnt_after_pop <= CntW'(4));
      end
      default: begin
        cand.kind = BeatMeta;
        for (int j = 0; j < Lanes; j++) begin
          cand.data[64*j+:64] = rec_q[{mj_q[0], 2'(j)}];
        end
        cand.bytes = (meta_rem >= 4'd4) ? BeatBytesW'(BeatBytes) : BeatBytesW'({meta_rem, 3'b000});
        cand.last  = meta_final;
        cand.err   = meta_final && (in_err_q || pi_err_q);
        cand_valid = 1'b1;
      end
    endcase
  end

  assign push_out  = cand_valid && skid_ready;
  assign pack_push = (st_q == StBody) && in_take && (n_data != '0);
  assign meta_go   = (st_q == StBody) && in_done_q && (pack_cnt == '0) && !guard_valid_q;

  // Packer
  kh_pi_pack #(
      .InMax(Lanes),
      .Cap  (PackCap)
  ) u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .push_i     (pack_push),
      .push_n_i   (n_data),
      .push_data_i(compact),
      .pop_i      (pack_pop),
      .out_data_o (pack_data),
      .cnt_o      (pack_cnt)
  );

  // Chunk state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q      <= StIdle;
      gen_q     <= 1'b0;
      pi_on_q   <= 1'b0;
      blk4k_q   <= 1'b0;
      pos_q     <= '0;
      rin_q     <= '0;
      in_done_q <= 1'b0;
      in_err_q  <= 1'b0;
      mj_q      <= '0;
    end else if (clr_i) begin
      st_q      <= StIdle;
      gen_q     <= 1'b0;
      pi_on_q   <= 1'b0;
      blk4k_q   <= 1'b0;
      pos_q     <= '0;
      rin_q     <= '0;
      in_done_q <= 1'b0;
      in_err_q  <= 1'b0;
      mj_q      <= '0;
    end else begin
      case (st_q)
        StIdle: begin
          if (in_take) begin
            st_q      <= in_hdr.fmt.ms8 ? StBody : StPass;
            gen_q     <= in_hdr.pract && (in_hdr.fmt.pi_type != '0);
            pi_on_q   <= in_hdr.fmt.pi_type != '0;
            blk4k_q   <= in_hdr.fmt.lbads_4k;
            pos_q     <= '0;
            rin_q     <= '0;
            in_done_q <= 1'b0;
            in_err_q  <= 1'b0;
            mj_q      <= '0;
          end
        end
        StPass: begin
          if (in_take && in_i.last) begin
            st_q <= StIdle;
          end
        end
        StBody: begin
          if (in_take) begin
            pos_q <= has_rec ? (pos_q + 10'(in_nq) - data_qw - 10'd1) : (pos_q + 10'(in_nq));
            if (has_rec && (rin_q != 4'(MaxRec))) begin
              rin_q <= rin_q + 4'd1;
            end
            if (in_i.last) begin
              in_done_q <= 1'b1;
              in_err_q  <= in_i.err;
            end
          end
          if (meta_go) begin
            st_q <= StMeta;
          end
        end
        default: begin
          if (push_out) begin
            mj_q <= mj_q + 2'd1;
            if (meta_final) begin
              st_q <= StIdle;
            end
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

  // Guard over buffer data beats
  assign bcnt_last = blk4k_q ? 7'd127 : 7'd15;

  kh_pi_crc u_crc (
      .crc_i (crc_q & {16{bcnt_q != '0}}),
      .data_i(pack_data),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcnt_q        <= '0;
      blk_out_q     <= '0;
      guard_valid_q <= 1'b0;
    end else if (clr_i) begin
      bcnt_q        <= '0;
      blk_out_q     <= '0;
      guard_valid_q <= 1'b0;
    end else begin
      if (chk_fire) begin
        guard_valid_q <= 1'b0;
      end
      if ((st_q == StIdle) && in_take) begin
        bcnt_q    <= '0;
        blk_out_q <= '0;
      end else if (pack_pop && (pack_cnt >= CntW'(4))) begin
        if (bcnt_q == bcnt_last) begin
          bcnt_q        <= '0;
          guard_valid_q <= pi_on_q;
          if (blk_out_q != 4'(MaxRec)) begin
            blk_out_q <= blk_out_q + 4'd1;
          end
        end else begin
          bcnt_q <= bcnt_q + 7'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_pop && pi_on_q) begin
      crc_q <= crc_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_pop && pi_on_q && (bcnt_q == bcnt_last)) begin
      guard_q     <= crc_next;
      guard_blk_q <= blk_out_q[2:0];
    end
  end

  // Check or generate one record per block once its record is in
  assign chk_fire = guard_valid_q && (gen_q || (4'(guard_blk_q) < rin_q) || (in_done_q && in_err_q));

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

  assign gen_rec = {
    ref_run_q[7:0],
    ref_run_q[15:8],
    ref_run_q[23:16],
    ref_run_q[31:24],
    app_tag_q[7:0],
    app_tag_q[15:8],
    guard_q[7:0],
    guard_q[15:8]
  };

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
    end else if (chk_fire && !gen_q && !pi_err_q && (guard_fail || app_fail || ref_fail)) begin
      pi_err_q <= 1'b1;
      err_sc_q <= guard_fail ? ScGuardCheck : (app_fail ? ScAppTagCheck : ScRefTagCheck);
    end
  end

  always_ff @(posedge clk_i) begin
    if ((st_q == StIdle) && in_take) begin
      ref_run_q <= in_hdr.ref_tag;
    end else if (chk_fire && (pi_type_q != PiType3)) begin
      ref_run_q <= ref_run_q + 32'd1;
    end
  end

  // Store records
  for (genvar r = 0; r < MaxRec; r++) begin : g_rec
    always_ff @(posedge clk_i) begin
      if (in_take && (st_q == StBody) && has_rec && (rin_q == 4'(r))) begin
        rec_q[r] <= lane[rec_lane];
      end else if (chk_fire && gen_q && (guard_blk_q == 3'(r))) begin
        rec_q[r] <= gen_rec;
      end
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
      .fail_i      ((st_q == StMeta) && meta_final && post_evt),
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
  // A chunk opens with its header
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (st_q == StIdle) && in_valid_i |-> in_i.kind == BeatHdr);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((st_q == StPass) || ((st_q == StBody) && !in_done_q)) && in_valid_i |->
    in_i.kind == BeatData);

  // Split streams move in whole qwords
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (st_q == StBody) && in_take && !in_i.err |-> in_i.bytes[2:0] == '0);

  // Never more records than a chunk holds
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_take && (st_q == StBody) && has_rec |-> rin_q < 4'(MaxRec));

  // A full chunk has one record per block
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    meta_go && !in_err_q && !gen_q |-> rin_q == blk_out_q);

  // One block guard waits at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    guard_valid_q && !chk_fire |-> !(pack_pop && (pack_cnt >= CntW'(4)) && (bcnt_q == bcnt_last)));
`endif

endmodule

// Write data realigner

module kh_dmawr_align
  import kh_pkg::*;
#(
    parameter type beat_t = kh_pkg::kh_beat_t,
    parameter type op_t   = logic
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   clr_i,
    input  logic   op_valid_i,
    input  op_t    op_i,
    output logic   op_pop_o,
    input  beat_t  beat_i,
    input  logic   beat_valid_i,
    output logic   beat_ready_o,
    output axi_w_t w_o,
    output logic   w_valid_o,
    input  logic   w_ready_i,
    output logic   busy_o
);

  localparam int unsigned CatBytes = 2 * BeatBytes;
  localparam int unsigned PosW = 6;
  localparam logic [PosW-1:0] Empty = PosW'(BeatBytes);

  // Realigner operation kinds
  localparam logic [1:0] OpHdr = 2'd0;
  localparam logic [1:0] OpWrite = 2'd1;
  localparam logic [1:0] OpSkip = 2'd2;
  localparam logic [1:0] OpDrain = 2'd3;

  typedef logic [CatBytes-1:0][7:0] cat_t;
  typedef logic [BeatBytes-1:0][7:0] lanes_t;

  // Held stream beat and read position
  logic   [      BeatW-1:0] hold_q;
  logic   [       PosW-1:0] pos_q;
  logic   [       PosW-1:0] hold_bytes_q;
  logic                     open_q;
  logic                     skip_act_q;
  logic   [ChunkBytesW-1:0] skip_rem_q;

  logic                     in_valid;
  logic   [       PosW-1:0] avail;
  logic                     need_in;
  logic                     take_in;
  logic                     load_hold;
  logic   [       PosW-1:0] pos_next;
  logic   [       PosW-1:0] bytes_next;
  logic                     go;
  logic                     pop;
  logic   [ChunkBytesW-1:0] skip_rem;
  logic   [ChunkBytesW-1:0] skip_cnt;
  cat_t                     cat;
  lanes_t                   shifted;
  logic   [  BeatBytes-1:0] strb;
  logic   [       PosW-1:0] shift;

  // Output channel
  axi_w_t                   w_in;
  logic                     w_push;
  logic                     w_ready;
  logic   [            1:0] unused_w_count;

  assign in_valid = beat_valid_i && !clr_i;
  assign avail = hold_bytes_q - pos_q;
  assign skip_rem = skip_act_q ? skip_rem_q : op_i.n;

  // Rotate the held beat and the next one so that stream byte pos lands on lane lo
  assign cat = {beat_i.data, hold_q};
  assign shift = pos_q - PosW'(op_i.lo);

  function automatic lanes_t rotate(cat_t in, logic [PosW-1:0] amount);
    cat_t stage;
    stage = in;
    for (int k = 0; k < PosW; k++) begin
      if (amount[k]) begin
        stage = cat_t'({stage, stage} >> (8 * (1 << k)));
      end
    end
    return stage[BeatBytes-1:0];
  endfunction

  assign shifted = rotate(cat, shift);

  always_comb begin
    for (int l = 0; l < BeatBytes; l++) begin
      strb[l] = (l >= int'(op_i.lo)) && (l < int'(op_i.lo) + int'(op_i.n));
    end
  end

  // Step the current operation
  always_comb begin
    need_in    = 1'b0;
    go         = 1'b0;
    take_in    = 1'b0;
    load_hold  = 1'b0;
    pop        = 1'b0;
    pos_next   = pos_q;
    bytes_next = hold_bytes_q;
    skip_cnt   = '0;
    w_push     = 1'b0;
    if (op_valid_i && !clr_i) begin
      case (op_i.kind)
        OpHdr: begin
          go         = in_valid;
          take_in    = go;
          pop        = go;
          pos_next   = Empty;
          bytes_next = Empty;
        end
        OpWrite: begin
          need_in = (32'(op_i.n) > 32'(avail));
          go      = (!need_in || in_valid) && w_ready;
          take_in = go && need_in;
          pop     = go;
          w_push  = go;
          if (need_in) begin
            load_hold  = 1'b1;
            pos_next   = pos_q + PosW'(op_i.n) - PosW'(BeatBytes);
            bytes_next = beat_i.bytes;
          end else begin
            pos_next = pos_q + PosW'(op_i.n);
          end
        end
        OpSkip: begin
          if (avail != '0) begin
            go       = 1'b1;
            skip_cnt = (32'(skip_rem) < 32'(avail)) ? skip_rem : ChunkBytesW'(avail);
            pos_next = pos_q + PosW'(skip_cnt);
          end else if (in_valid) begin
            go = 1'b1;
            take_in = 1'b1;
            load_hold = 1'b1;
            skip_cnt = (32'(skip_rem) < 32'(beat_i.bytes)) ? skip_rem : ChunkBytesW'(beat_i.bytes);
            pos_next = PosW'(skip_cnt);
            bytes_next = beat_i.bytes;
          end
          pop = go && (skip_cnt == skip_rem);
        end
        OpDrain: begin
          pos_next   = Empty;
          bytes_next = Empty;
          go         = !open_q || in_valid;
          take_in    = open_q && in_valid;
          pop        = !open_q || (in_valid && beat_i.last);
        end
      endcase
      // An emptied beat reads as empty, so the next byte comes from the stream
      if (pos_next == bytes_next) begin
        pos_next   = Empty;
        bytes_next = Empty;
      end
    end
  end

  assign op_pop_o = pop;
  assign beat_ready_o = take_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q        <= Empty;
      hold_bytes_q <= Empty;
      open_q       <= 1'b0;
      skip_act_q   <= 1'b0;
      skip_rem_q   <= '0;
    end else if (clr_i) begin
      pos_q        <= Empty;
      hold_bytes_q <= Empty;
      open_q       <= 1'b0;
      skip_act_q   <= 1'b0;
      skip_rem_q   <= '0;
    end else begin
      if (go) begin
        pos_q        <= pos_next;
        hold_bytes_q <= bytes_next;
      end
      if (take_in) begin
        open_q <= (op_i.kind == OpHdr) || !beat_i.last;
      end
      if (go && (op_i.kind == OpSkip)) begin
        skip_act_q <= !pop;
        skip_rem_q <= skip_rem - skip_cnt;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_hold && take_in) begin
      hold_q <= beat_i.data;
    end
  end

  // Write channels
  always_comb begin
    w_in.data = shifted;
    w_in.strb = strb;
    w_in.last = op_i.last;
  end

  kh_fifo #(
      .T    (axi_w_t),
      .Depth(2)
  ) u_w (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (w_push),
      .in_ready_o (w_ready),
      .in_data_i  (w_in),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .out_data_o (w_o),
      .count_o    (unused_w_count)
  );


  logic unused_inputs;

  assign unused_inputs = beat_i.err;
  assign busy_o = open_q || w_valid_o;

`ifndef SYNTHESIS
  // The header opens a chunk, data follows it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_in && (op_i.kind == OpHdr) |-> (beat_i.kind == BeatHdr) && !open_q &&
    (pos_q == Empty));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_in && (op_i.kind != OpHdr) |-> (beat_i.kind == BeatData) && open_q);

  // Only the final beat of a chunk is short, and nothing is read past it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_in && (op_i.kind != OpHdr) && !beat_i.last |-> beat_i.bytes == PosW'(BeatBytes));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    need_in && op_valid_i |-> (hold_bytes_q == Empty) || (avail == '0) || open_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_in && (op_i.kind == OpWrite) |-> 32'(pos_next) <= 32'(Empty));

  // Streams end exactly at a chunk end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid_i && (op_i.kind == OpHdr) |-> !open_q);

  // Write data held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));
`endif

endmodule

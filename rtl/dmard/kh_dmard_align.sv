// Drain realigner

module kh_dmard_align
  import kh_pkg::*;
#(
    parameter  int unsigned OutDepth  = 4,
    parameter  int unsigned StreamW   = 3,
    localparam int unsigned LaneWidth = $clog2(BeatBytes)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Drain operations, RAM data one cycle after a data operation and header
    // data one cycle after a header operation
    input  logic                           op_valid_i,
    input  logic          [           1:0] op_kind_i,
    input  logic          [ LaneWidth-1:0] op_lane_i,
    input  logic          [BeatBytesW-1:0] op_bytes_i,
    input  logic          [ LaneWidth-1:0] op_res_i,
    input  logic                           op_last_i,
    input  logic          [   StreamW-1:0] op_stream_i,
    input  logic          [     BeatW-1:0] ram_data_i,
    input  kh_chunk_hdr_t                  hdr_i,
    output logic                           credit_o,

    // Host stream
    output kh_beat_t               beat_o,
    output logic     [StreamW-1:0] beat_stream_o,
    output logic                   beat_valid_o,
    input  logic                   beat_ready_i,

    output logic busy_o
);

  localparam logic [1:0] OpHdr = 2'd0;
  localparam logic [1:0] OpData = 2'd1;
  localparam logic [1:0] OpFlush = 2'd2;
  localparam logic [1:0] OpErrEnd = 2'd3;
  localparam int unsigned CountWidth = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [1:0]            kind;
    logic [LaneWidth-1:0]  lane;
    logic [BeatBytesW-1:0] bytes;
    logic [LaneWidth-1:0]  res;
    logic                  last;
    logic [StreamW-1:0]    stream;
  } op_t;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    kh_beat_t           beat;
  } out_t;

  op_t                       op_in;
  logic                      read_valid_q;
  op_t                       read_op_q;
  logic                      align_valid_q;
  op_t                       align_op_q;
  logic     [     BeatW-1:0] data_q;
  logic     [     BeatW-1:0] residue_q;
  logic     [     BeatW-1:0] rotated;
  logic     [     BeatW-1:0] merged;
  logic     [ LaneWidth-1:0] shift;
  logic     [BeatBytesW-1:0] total;
  logic                      push;
  kh_beat_t                  push_beat;
  logic                      push_ready;
  out_t                      push_entry;
  out_t                      out_entry;
  logic     [CountWidth-1:0] out_count;
  logic                      residue_load;
  logic     [     BeatW-1:0] residue_d;

  assign op_in.kind = op_kind_i;
  assign op_in.lane = op_lane_i;
  assign op_in.bytes = op_bytes_i;
  assign op_in.res = op_res_i;
  assign op_in.last = op_last_i;
  assign op_in.stream = op_stream_i;

  // Stage 1: RAM read in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      align_valid_q <= 1'b0;
    end else if (clr_i) begin
      read_valid_q  <= 1'b0;
      align_valid_q <= 1'b0;
    end else begin
      read_valid_q  <= op_valid_i;
      align_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid_i) begin
      read_op_q <= op_in;
    end
  end

  // Stage 2: register the RAM output before the shifter
  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      align_op_q <= read_op_q;
    end
  end

  // Hold the header in the data register, since a header beat has no data
  always_ff @(posedge clk_i) begin
    if (read_valid_q && read_op_q.kind == OpData) begin
      data_q <= ram_data_i;
    end else if (read_valid_q && read_op_q.kind == OpHdr) begin
      data_q <= BeatW'(hdr_i);
    end
  end

  // Rotate so that the first valid byte lands behind the residue
  assign shift   = align_op_q.res - align_op_q.lane;
  assign rotated = BeatW'(({data_q, data_q} << (8 * shift)) >> BeatW);

  always_comb begin
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      merged[8*i+:8] = (LaneWidth'(i) < align_op_q.res) ? residue_q[8*i+:8] : rotated[8*i+:8];
    end
  end

  assign total = BeatBytesW'(align_op_q.res) + align_op_q.bytes;

  // Form the output beat
  always_comb begin
    push = 1'b0;
    push_beat = '0;
    residue_load = 1'b0;
    residue_d = merged;
    if (align_valid_q) begin
      unique case (align_op_q.kind)
        OpHdr: begin
          push = 1'b1;
          push_beat.kind = BeatHdr;
          push_beat.data = data_q;
          push_beat.bytes = BeatBytesW'(BeatBytes);
        end
        OpData: begin
          push_beat.kind = BeatData;
          push_beat.data = merged;
          residue_load   = 1'b1;
          if (total >= BeatBytesW'(BeatBytes)) begin
            push = 1'b1;
            push_beat.bytes = BeatBytesW'(BeatBytes);
            push_beat.last = align_op_q.last;
            residue_d = rotated;
          end else if (align_op_q.last) begin
            push = 1'b1;
            push_beat.bytes = total;
            push_beat.last = 1'b1;
          end
        end
        OpFlush: begin
          push = 1'b1;
          push_beat.kind = BeatData;
          push_beat.data = residue_q;
          push_beat.bytes = BeatBytesW'(align_op_q.res);
          push_beat.last = 1'b1;
        end
        OpErrEnd: begin
          push = 1'b1;
          push_beat.kind = BeatData;
          push_beat.last = 1'b1;
          push_beat.err = 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (residue_load) begin
      residue_q <= residue_d;
    end
  end

  // Output queue with space reserved for every operation in flight
  assign push_entry.stream = align_op_q.stream;
  assign push_entry.beat   = push_beat;

  kh_fifo #(
      .T    (out_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (push_entry),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (out_entry),
      .count_o    (out_count)
  );

  assign beat_o = out_entry.beat;
  assign beat_stream_o = out_entry.stream;

  assign credit_o = ({1'b0, out_count} + CountWidth'(read_valid_q) + CountWidth'(align_valid_q)) <
                    (CountWidth + 1)'(OutDepth);
  assign busy_o = read_valid_q | align_valid_q | beat_valid_o;

`ifndef SYNTHESIS
  // The reserved space is always there
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) push |-> push_ready);

  // An operation enters only with credit
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_i |-> credit_o);

  // A data operation never starts past the residue
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    align_valid_q && align_op_q.kind == OpData |->
    align_op_q.bytes != '0 && (32'(align_op_q.lane) + 32'(align_op_q.bytes)) <= BeatBytes);
`endif

endmodule

// List beat rows of all walkers

module kh_ptrwalk_rows
  import kh_pkg::*;
  import kh_ptrwalk_defs_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    localparam int unsigned NumWalkers = Cfg.walkers,
    localparam int unsigned IdxW = (NumWalkers > 1) ? $clog2(NumWalkers) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Registered list read beat
    input logic   r_valid_i,
    input axi_r_t r_i,

    // Walkers
    input  row_req_t [NumWalkers-1:0]            req_i,
    output row_rsp_t [NumWalkers-1:0]            rsp_o,
    output follow_t                              follow_o,
    output logic     [NumWalkers-1:0][HeldW-1:0] held_add_o,
    output ent_t                                 push_ent_o
);

  localparam int unsigned Depth = NumWalkers * Rows;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned PickW = 128;

  // --------------------------------------------------------------------------
  // Arrival
  // --------------------------------------------------------------------------

  logic [IdxW-1:0] r_walker;
  row_req_t arr;
  logic r_err;
  logic r_take;
  logic [Lanes-1:0][RemW-1:0] lane_held;
  logic [Lanes-1:0] lane_unused;
  logic [Lanes-1:0] lane_follow_ok;
  follow_t [Lanes-1:0] lane_follow;
  logic [HeldW-1:0] held_sum;
  logic link_hit;
  logic link_ok;
  follow_t link_follow;

  assign r_walker = r_i.id[IdxW:1];
  assign arr = req_i[r_walker];
  assign r_err = r_i.resp[1];
  assign r_take = r_valid_i & ~r_err;

  // Decode every lane of the beat for its bytes and its link
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    ent_t prp_ent;
    logic [63:0] word;

    assign word = r_i.data[64*lane+:64];
    assign prp_ent = prp_entry(word, arr.arr_link[lane]);

    if (Cfg.sgl_en && lane < 2) begin : g_sgl
      sgl_desc_t desc;
      ent_t sgl_ent;

      assign desc = r_i.data[128*lane+:128];
      assign sgl_ent = sgl_entry(desc, arr.arr_link[lane], 1'b0, arr.to_host);
      assign lane_unused[lane] = ^{prp_ent, sgl_ent};
      assign lane_held[lane] = arr.sgl ? held_len(
          sgl_ent.kind, sgl_ent.len
      ) : held_len(
          prp_ent.kind, prp_ent.len
      );
      assign lane_follow_ok[lane] = arr.sgl ? sgl_link_ok(
          desc.dtype, desc.subtype, desc.len, desc.addr[3:0]
      ) : (word[PageOffW-1:0] == '0);
      assign lane_follow[lane].pfn = arr.sgl ? desc.addr[HaddrW-1:PageOffW] :
                                               word[HaddrW-1:PageOffW];
      assign lane_follow[lane].offset = arr.sgl ? desc.addr[PageOffW-1:0] : '0;
      assign lane_follow[lane].need = NeedW'(desc.len[31:4]);
      assign lane_follow[lane].seg_last = (desc.dtype == SglLastSegment);
    end else begin : g_prp
      assign lane_unused[lane] = ^prp_ent;
      assign lane_held[lane] = held_len(prp_ent.kind, prp_ent.len);
      assign lane_follow_ok[lane] = (word[PageOffW-1:0] == '0);
      assign lane_follow[lane].pfn = word[HaddrW-1:PageOffW];
      assign lane_follow[lane].offset = '0;
      assign lane_follow[lane].need = '0;
      assign lane_follow[lane].seg_last = 1'b0;
    end
  end

  // Sum the data bytes and pick the link lane
  always_comb begin
    held_sum = '0;
    link_hit = 1'b0;
    link_ok = 1'b0;
    link_follow = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (arr.arr_hit[lane]) begin
        held_sum = held_sum + HeldW'(lane_held[lane]);
        if (arr.arr_link[lane]) begin
          link_hit = 1'b1;
          link_ok = lane_follow_ok[lane];
          link_follow = lane_follow[lane];
        end
      end
    end
  end

  assign follow_o = link_follow;

  // Row table ports
  logic re;
  logic [AddrW-1:0] raddr;
  logic [255:0] rdata;

  // --------------------------------------------------------------------------
  // Reads toward the head queues
  // --------------------------------------------------------------------------

  logic [NumWalkers-1:0] rd_req;
  logic [NumWalkers-1:0] rd_gnt;
  logic [IdxW-1:0] rd_idx;
  logic rd_take;
  row_req_t rd_sel;

  for (genvar w = 0; w < NumWalkers; w++) begin : g_req
    assign rd_req[w] = req_i[w].rd_req;
  end

  kh_rr_arb #(
      .N(NumWalkers)
  ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_req),
      .gnt_o    (rd_gnt),
      .gnt_idx_o(rd_idx),
      .advance_i(rd_take)
  );

  assign rd_take = (|rd_req) & ~clr_i;
  assign rd_sel = req_i[rd_idx];
  assign re = rd_take;
  assign raddr = AddrW'({rd_idx, rd_sel.rd_row});

  // Write each beat into its walker's row as it came, and read one row per cycle
  kh_rf_1r1w #(
      .Width(256),
      .Depth(Depth)
  ) u_rows (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (r_take),
      .waddr_i(AddrW'({r_walker, arr.arr_row})),
      .wdata_i(r_i.data)
  );

  // Stage 1: the row is read
  logic s1_valid_q;
  logic [IdxW-1:0] s1_walker_q;
  logic [LaneW-1:0] s1_lane_q;
  logic s1_link_q;
  logic s1_end_q;
  logic s1_sgl_q;
  logic s1_to_host_q;

  // Stage 2: the lane is picked
  logic s2_valid_q;
  logic [IdxW-1:0] s2_walker_q;
  logic s2_link_q;
  logic s2_end_q;
  logic s2_sgl_q;
  logic s2_to_host_q;
  logic [PickW-1:0] pick_q;
  logic [PickW-1:0] pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else if (clr_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= rd_take;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_take) begin
      s1_walker_q  <= rd_idx;
      s1_lane_q    <= rd_sel.rd_lane;
      s1_link_q    <= rd_sel.rd_link;
      s1_end_q     <= rd_sel.rd_end;
      s1_sgl_q     <= rd_sel.sgl;
      s1_to_host_q <= rd_sel.to_host;
    end
    if (s1_valid_q) begin
      s2_walker_q  <= s1_walker_q;
      s2_link_q    <= s1_link_q;
      s2_end_q     <= s1_end_q;
      s2_sgl_q     <= s1_sgl_q;
      s2_to_host_q <= s1_to_host_q;
      pick_q       <= pick;
    end
  end

  // Pick the entry's lane from the row
  if (Cfg.sgl_en) begin : g_sgl_pick
    assign pick = s1_sgl_q ? rdata[PickW*s1_lane_q[0]+:PickW] : PickW'(rdata[64*s1_lane_q+:64]);
  end else begin : g_prp_pick
    logic unused_sgl;
    assign unused_sgl = s1_sgl_q;
    assign pick = PickW'(rdata[64*s1_lane_q+:64]);
  end

  // Stage 3: decode the entry into the walker's head queue
  if (Cfg.sgl_en) begin : g_sgl_decode
    assign push_ent_o = s2_sgl_q ? sgl_entry(
        pick_q, s2_link_q, s2_end_q, s2_to_host_q
    ) : prp_entry(
        pick_q[63:0], s2_link_q
    );
  end else begin : g_prp_decode
    logic unused_pick;
    assign unused_pick = ^{pick_q[PickW-1:64], s2_end_q, s2_sgl_q, s2_to_host_q};
    assign push_ent_o  = prp_entry(pick_q[63:0], s2_link_q);
  end

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------

  for (genvar w = 0; w < NumWalkers; w++) begin : g_rsp
    logic mine;

    assign mine = r_valid_i & (r_walker == IdxW'(w));
    assign rsp_o[w].arr_valid = mine;
    assign rsp_o[w].fetch_err = mine & r_err;
    assign rsp_o[w].follow = mine & ~r_err & link_hit & link_ok;
    assign rsp_o[w].kill = mine & ~r_err & link_hit & ~link_ok;
    assign rsp_o[w].rd_gnt = rd_take & rd_gnt[w];
    assign rsp_o[w].push = s2_valid_q & (s2_walker_q == IdxW'(w));
    assign held_add_o[w] = (mine & ~r_err) ? held_sum : '0;
  end

  // Fields that only help debug or belong to the other build
  logic unused_fields;
  assign unused_fields = ^{r_i.id, r_i.resp[0], r_i.last, arr, rd_sel, lane_unused};

`ifndef SYNTHESIS
  // One read per cycle, granted only where asked
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_gnt & rd_req));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_take |-> rd_req[rd_idx]);

  // A beat only comes for a walker that exists
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_i |-> 32'(r_i.id[2:1]) < NumWalkers);
`endif

endmodule

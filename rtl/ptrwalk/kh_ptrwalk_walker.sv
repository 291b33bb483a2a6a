// PRP and SGL walker

module kh_ptrwalk_walker
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter int unsigned Index = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Job
    input  logic                            job_valid_i,
    input  kh_walk_job_t                    job_i,
    output logic                            free_o,
    input  logic         [Cfg.num_tags-1:0] cancel_i,
    input  logic                            drain_i,

    // Bind to kh_media
    output logic            bind_valid_o,
    output logic [TagW-1:0] tag_o,
    input  logic            bind_ready_i,

    // Ready read chunks
    input  logic         chunk_valid_i,
    input  kh_rd_chunk_t chunk_i,
    output logic         chunk_ready_o,

    // Segments
    output kh_seg_t seg_o,
    output logic    seg_valid_o,
    input  logic    seg_ready_i,

    // Release
    input logic rel_i,

    // List fetches
    output axi_ax_t ar_o,
    output logic    ar_valid_o,
    input  logic    ar_ready_i,
    input  logic    r_valid_i,
    input  axi_r_t  r_i,

    // Errors
    output logic       evt_valid_o,
    output kh_status_t evt_status_o,
    input  logic       evt_ready_i,

    output logic busy_o
);

  localparam int unsigned Slots = 16;
  localparam int unsigned EntryIdxW = $clog2(Slots);
  localparam int unsigned UsedW = EntryIdxW + 1;
  localparam int unsigned GroupMax = 8;
  localparam int unsigned CntW = 4;
  localparam int unsigned RefillLevel = 4;
  localparam int unsigned NeedW = 28;
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned RemW = 13;
  localparam logic [RemW-1:0] RemMax = '1;

  typedef enum logic [1:0] {
    EntData,
    EntBucket,
    EntSkip,
    EntBad
  } ent_kind_e;

  typedef struct packed {
    ent_kind_e           kind;
    logic [PfnW-1:0]     pfn;
    logic [PageOffW-1:0] offset;
    logic [31:0]         len;
    logic                sgl_end;
    logic [7:0]          sc;
  } ent_t;

  typedef enum logic [3:0] {
    StIdle,
    StSize,
    StPages,
    StSeed,
    StLoad,
    StChunk,
    StCalc,
    StEmit,
    StSettle,
    StDrop,
    StMark,
    StWaitRel
  } state_e;

  // SGL descriptor fields
  typedef struct packed {
    logic [3:0]  dtype;
    logic [3:0]  subtype;
    logic [23:0] rsvd;
    logic [31:0] len;
    logic [63:0] addr;
  } sgl_desc_t;

  // --------------------------------------------------------------------------
  // Entry decode
  // --------------------------------------------------------------------------

  function automatic ent_t bad_entry(logic [7:0] sc);
    ent_t e;
    e = '0;
    e.kind = EntBad;
    e.sc = sc;
    return e;
  endfunction

  // A PRP entry after PRP1 must point to the start of a page
  function automatic ent_t prp_entry(logic [63:0] value, logic link);
    ent_t e;
    e = '0;
    e.pfn = value[HaddrW-1:PageOffW];
    e.len = 32'(PageBytes);
    if (value[PageOffW-1:0] != '0) begin
      e = bad_entry(ScPrpOffsetInvalid);
    end else begin
      e.kind = link ? EntSkip : EntData;
    end
    return e;
  endfunction

  function automatic logic sgl_link_ok(logic [3:0] dtype, logic [3:0] subtype, logic [31:0] len,
                                       logic [3:0] addr_low);
    return (dtype == SglSegment || dtype == SglLastSegment) && subtype == 4'h0 && len != '0 &&
        len[3:0] == '0 && addr_low == '0;
  endfunction

  function automatic ent_t sgl_entry(sgl_desc_t d, logic link, logic sgl_end, logic to_host);
    ent_t e;
    logic unused_rsvd;
    unused_rsvd = ^d.rsvd;
    e = '0;
    e.pfn = d.addr[HaddrW-1:PageOffW];
    e.offset = d.addr[PageOffW-1:0];
    e.len = d.len;
    e.sgl_end = sgl_end;
    if (d.dtype > SglLastSegment) begin
      e = bad_entry(ScSglTypeInvalid);
    end else if (link) begin
      if (d.dtype != SglSegment && d.dtype != SglLastSegment) begin
        e = bad_entry(ScSglSegInvalid);
      end else if (d.subtype != 4'h0) begin
        e = bad_entry(ScSglTypeInvalid);
      end else if (!sgl_link_ok(d.dtype, d.subtype, d.len, d.addr[3:0])) begin
        e = bad_entry(ScSglSegInvalid);
      end else begin
        e.kind = EntSkip;
      end
    end else if (d.dtype == SglSegment || d.dtype == SglLastSegment) begin
      e = bad_entry(ScSglSegInvalid);
    end else if (d.subtype != 4'h0 || (d.dtype == SglBitBucket && !to_host)) begin
      e = bad_entry(ScSglTypeInvalid);
    end else begin
      e.kind = (d.dtype == SglBitBucket) ? EntBucket : EntData;
    end
    return e;
  endfunction

  // --------------------------------------------------------------------------
  // Job registers
  // --------------------------------------------------------------------------

  state_e state_q;
  kh_walk_job_t job_q;
  logic sgl_mode;
  logic read_chunks;
  logic cancel_q;
  logic abort;
  logic fetch_err;
  logic rel_q;
  logic bind_q;
  logic evt_q;
  kh_status_t evt_status_q;
  logic [31:0] rest_q;
  logic only_first_q;
  logic [20:0] pages_q;
  logic [$clog2(SettleCycles+1)-1:0] settle_q;
  logic [1:0] groups_busy;

  assign sgl_mode = Cfg.sgl_en & job_q.sgl;
  assign read_chunks = job_q.to_host & ~job_q.fw_slot;

  // Host bytes per full chunk
  logic carry_meta;
  logic [RemW-1:0] chunk_host;
  logic [31:0] ref_step;

  if (Cfg.pi_en) begin : g_pi
    assign carry_meta = job_q.fmt.ms8 & ~(job_q.pract & (job_q.fmt.pi_type != 2'd0));
    assign chunk_host = !carry_meta ? RemW'(4096) : job_q.fmt.lbads_4k ? RemW'(4104) : RemW'(4160);
    assign ref_step = (job_q.fmt.pi_type == 2'd1 || job_q.fmt.pi_type == 2'd2) ?
                      (job_q.fmt.lbads_4k ? 32'd1 : 32'd8) : 32'd0;
  end else begin : g_no_pi
    assign carry_meta = 1'b0;
    assign chunk_host = RemW'(4096);
    assign ref_step   = '0;
  end

  // --------------------------------------------------------------------------
  // Entry queue
  // --------------------------------------------------------------------------

  ent_t [Slots-1:0] ent_q;
  logic [Slots-1:0] ent_valid_q;
  logic [EntryIdxW-1:0] rd_ptr_q;
  logic [EntryIdxW-1:0] alloc_ptr_q;
  logic [UsedW-1:0] used_q;
  logic head_valid;
  ent_t head;
  logic pop;
  logic [1:0] seed_count;
  ent_t [1:0] seed;
  logic [CntW-1:0] alloc_count;
  logic [Slots-1:0] ent_write;
  ent_t [Slots-1:0] ent_wdata;

  assign head_valid = (used_q != '0) & ent_valid_q[rd_ptr_q];
  assign head = ent_q[rd_ptr_q];

  // --------------------------------------------------------------------------
  // List fetch
  // --------------------------------------------------------------------------

  logic f_active_q;
  logic f_wait_q;
  logic f_dead_q;
  logic f_seg_last_q;
  logic [PfnW-1:0] f_pfn_q;
  logic [PfnW-1:0] f_pfn_next_q;
  logic [PageOffW-1:0] f_off_q;
  logic [NeedW-1:0] f_need_q;
  logic f_start;
  logic [PfnW-1:0] f_start_pfn;
  logic [PageOffW-1:0] f_start_off;
  logic [NeedW-1:0] f_start_need;
  logic f_start_seg_last;
  logic [1:0] grp_valid_q;
  logic [1:0][EntryIdxW-1:0] grp_base_q;
  logic [1:0][CntW-1:0] grp_count_q;
  logic [1:0][1:0] grp_lane_q;
  logic [1:0][1:0] grp_beat_q;
  logic [1:0] grp_link_q;
  logic [1:0] grp_seg_last_q;
  logic grp_sel;
  logic ar_valid_q;
  logic f_issue;
  logic [CntW-1:0] f_count;
  logic f_link;
  logic f_pos_last;
  logic [NeedW-1:0] f_data_count;
  logic [3:0] f_to_boundary;
  logic [9:0] f_slots_in_page;
  logic [7:0] f_bytes;
  logic [7:0] f_end;
  logic f_follow;
  logic [PfnW-1:0] f_follow_pfn;
  logic [PageOffW-1:0] f_follow_off;
  logic [NeedW-1:0] f_follow_need;
  logic f_follow_seg_last;
  logic f_kill;
  logic f_pfn_ok_q;

  assign groups_busy = grp_valid_q;
  assign grp_sel = grp_valid_q[0];

  // Size the next group
  always_comb begin
    f_slots_in_page = 10'd512 - 10'(f_off_q[PageOffW-1:3]);
    f_link = 1'b0;
    f_pos_last = 1'b0;
    if (sgl_mode) begin
      f_to_boundary = 4'd8 - 4'(f_off_q[6:4]);
      f_count = (f_need_q < NeedW'(f_to_boundary)) ? CntW'(f_need_q) : f_to_boundary;
      f_pos_last = (NeedW'(f_count) == f_need_q);
      f_link = f_pos_last & ~f_seg_last_q;
      f_data_count = NeedW'(f_count);
      f_bytes = {f_count, 4'h0};
    end else begin
      f_to_boundary = 4'd8 - 4'(f_off_q[5:3]);
      f_count = (f_need_q < NeedW'(f_to_boundary)) ? CntW'(f_need_q) : f_to_boundary;
      // The last slot of a list page chains to the next page when more entries remain
      f_link = (f_need_q > NeedW'(f_slots_in_page)) && (10'(f_count) == f_slots_in_page);
      f_data_count = NeedW'(f_count) - NeedW'(f_link);
      f_bytes = {1'b0, f_count, 3'h0};
    end
    f_end = 8'(f_off_q[4:0]) + f_bytes - 1'b1;
  end

  // Fetch while no more than four entries are in hand
  assign f_issue = f_active_q & f_pfn_ok_q & ~f_wait_q & ~f_dead_q & ~abort &
                   (state_q inside {StLoad, StChunk, StCalc, StEmit}) & ~(&grp_valid_q) &
                   ~ar_valid_q &
                   (used_q <= UsedW'(RefillLevel)) &
                   ((used_q + UsedW'(f_count)) <= UsedW'(Slots));

  logic [HaddrW-1:0] ar_addr_q;
  logic [7:0] ar_len_q;
  logic [HostIdW-1:0] ar_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (clr_i) begin
      ar_valid_q <= 1'b0;
    end else if (f_issue) begin
      ar_valid_q <= 1'b1;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f_issue) begin
      ar_addr_q <= {f_pfn_q, f_off_q};
      ar_len_q  <= 8'(f_end[7:5]);
      ar_id_q   <= HostIdW'({2'(Index), grp_sel});
    end
  end

  always_comb begin
    ar_o = '0;
    ar_o.id = ar_id_q;
    ar_o.addr = ar_addr_q;
    ar_o.len = ar_len_q;
    ar_o.size = 3'd5;
    ar_o.burst = AxiBurstIncr;
    ar_o.cache = 4'b0000;
  end

  assign ar_valid_o = ar_valid_q;

  // Decode R beats into their reserved slots
  logic r_grp;
  logic r_err;
  logic r_take;
  logic [3:0] lane_hit;
  logic [3:0][EntryIdxW-1:0] lane_slot;
  ent_t [3:0] lane_ent;
  logic [3:0] lane_link;
  logic [3:0] lane_follow;
  logic [3:0][PfnW-1:0] lane_pfn;
  logic [3:0][PageOffW-1:0] lane_off;
  logic [3:0][NeedW-1:0] lane_need;
  logic [3:0] lane_seg_last;

  assign r_grp  = r_i.id[0];
  assign r_err  = r_i.resp[1];
  assign r_take = r_valid_i & ~r_err;

  if (Cfg.sgl_en) begin : g_sgl_decode
    logic [3:0] prp_hit;
    logic [3:0][EntryIdxW-1:0] prp_slot;
    ent_t [3:0] prp_ent;
    logic [3:0] prp_link;
    logic [3:0] prp_ok;
    logic [1:0] sgl_hit;
    logic [1:0][EntryIdxW-1:0] sgl_slot;
    ent_t [1:0] sgl_ent;
    logic [1:0] sgl_link;
    logic [1:0] sgl_ok;
    sgl_desc_t [1:0] desc;

    // Two descriptors per beat
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      logic [4:0] pos;
      logic [4:0] idx;
      logic last_pos;

      assign desc[lane] = r_i.data[128*lane+:128];
      assign pos = 5'({grp_beat_q[r_grp], 1'b0}) + 5'(lane);
      assign idx = pos - 5'(grp_lane_q[r_grp]);
      assign last_pos = (idx == 5'(grp_count_q[r_grp]) - 5'd1);
      assign sgl_hit[lane] = (pos >= 5'(grp_lane_q[r_grp])) & (idx < 5'(grp_count_q[r_grp]));
      assign sgl_slot[lane] = grp_base_q[r_grp] + EntryIdxW'(idx);
      assign sgl_link[lane] = last_pos & grp_link_q[r_grp];
      assign sgl_ent[lane] = sgl_entry(
          desc[lane], sgl_link[lane], last_pos & grp_seg_last_q[r_grp], job_q.to_host
      );
      assign sgl_ok[lane] = sgl_link_ok(
          desc[lane].dtype, desc[lane].subtype, desc[lane].len, desc[lane].addr[3:0]
      );
    end

    for (genvar lane = 0; lane < 4; lane++) begin : g_prp
      kh_ptrwalk_prp_lane #(
          .Lane(lane),
          .IdxW(EntryIdxW)
      ) u_lane (
          .offset_i(r_i.data[64*lane+:PageOffW]),
          .beat_i  (grp_beat_q[r_grp]),
          .first_i (grp_lane_q[r_grp]),
          .count_i (grp_count_q[r_grp]),
          .base_i  (grp_base_q[r_grp]),
          .link_i  (grp_link_q[r_grp]),
          .hit_o   (prp_hit[lane]),
          .slot_o  (prp_slot[lane]),
          .link_o  (prp_link[lane]),
          .ok_o    (prp_ok[lane])
      );
      assign prp_ent[lane] = prp_entry(r_i.data[64*lane+:64], prp_link[lane]);
    end

    for (genvar lane = 0; lane < 4; lane++) begin : g_mux
      if (lane < 2) begin : g_both
        assign lane_hit[lane] = sgl_mode ? sgl_hit[lane] : prp_hit[lane];
        assign lane_slot[lane] = sgl_mode ? sgl_slot[lane] : prp_slot[lane];
        assign lane_ent[lane] = sgl_mode ? sgl_ent[lane] : prp_ent[lane];
        assign lane_link[lane] = sgl_mode ? sgl_link[lane] : prp_link[lane];
        assign lane_follow[lane] = sgl_mode ? sgl_ok[lane] : prp_ok[lane];
        assign lane_pfn[lane] = sgl_mode ? desc[lane].addr[HaddrW-1:PageOffW] :
                                           r_i.data[64*lane+PageOffW+:PfnW];
        assign lane_off[lane] = sgl_mode ? desc[lane].addr[PageOffW-1:0] : '0;
        assign lane_need[lane] = NeedW'(desc[lane].len[31:4]);
        assign lane_seg_last[lane] = (desc[lane].dtype == SglLastSegment);
      end else begin : g_prp_only
        assign lane_hit[lane] = ~sgl_mode & prp_hit[lane];
        assign lane_slot[lane] = prp_slot[lane];
        assign lane_ent[lane] = prp_ent[lane];
        assign lane_link[lane] = prp_link[lane];
        assign lane_follow[lane] = prp_ok[lane];
        assign lane_pfn[lane] = r_i.data[64*lane+PageOffW+:PfnW];
        assign lane_off[lane] = '0;
        assign lane_need[lane] = '0;
        assign lane_seg_last[lane] = 1'b0;
      end
    end
  end else begin : g_prp_decode
    for (genvar lane = 0; lane < 4; lane++) begin : g_prp
      kh_ptrwalk_prp_lane #(
          .Lane(lane),
          .IdxW(EntryIdxW)
      ) u_lane (
          .offset_i(r_i.data[64*lane+:PageOffW]),
          .beat_i  (grp_beat_q[r_grp]),
          .first_i (grp_lane_q[r_grp]),
          .count_i (grp_count_q[r_grp]),
          .base_i  (grp_base_q[r_grp]),
          .link_i  (grp_link_q[r_grp]),
          .hit_o   (lane_hit[lane]),
          .slot_o  (lane_slot[lane]),
          .link_o  (lane_link[lane]),
          .ok_o    (lane_follow[lane])
      );
      assign lane_ent[lane] = prp_entry(r_i.data[64*lane+:64], lane_link[lane]);
      assign lane_pfn[lane] = r_i.data[64*lane+PageOffW+:PfnW];
      assign lane_off[lane] = '0;
      assign lane_need[lane] = '0;
      assign lane_seg_last[lane] = 1'b0;
    end
  end

  always_comb begin
    ent_write = '0;
    ent_wdata = '0;
    f_follow = 1'b0;
    f_follow_pfn = '0;
    f_follow_off = '0;
    f_follow_need = '0;
    f_follow_seg_last = 1'b0;
    f_kill = 1'b0;

    // Seed from the command
    for (int unsigned i = 0; i < 2; i++) begin
      if (2'(i) < seed_count) begin
        ent_write[alloc_ptr_q+EntryIdxW'(i)] = 1'b1;
        ent_wdata[alloc_ptr_q+EntryIdxW'(i)] = seed[i];
      end
    end

    // List data, and the next list or segment address from its link
    for (int unsigned lane = 0; lane < 4; lane++) begin
      if (r_take && lane_hit[lane]) begin
        ent_write[lane_slot[lane]] = 1'b1;
        ent_wdata[lane_slot[lane]] = lane_ent[lane];
        if (lane_link[lane]) begin
          if (lane_follow[lane]) begin
            f_follow = 1'b1;
            f_follow_pfn = lane_pfn[lane];
            f_follow_off = lane_off[lane];
            f_follow_need = lane_need[lane];
            f_follow_seg_last = lane_seg_last[lane];
          end else begin
            f_kill = 1'b1;
          end
        end
      end
    end
  end

  assign fetch_err = r_valid_i & r_err;

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Slots; i++) begin
      if (ent_write[i]) begin
        ent_q[i] <= ent_wdata[i];
      end
    end
  end

  // Group tracking
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_valid_q <= '0;
      grp_base_q <= '0;
      grp_count_q <= '0;
      grp_lane_q <= '0;
      grp_beat_q <= '0;
      grp_link_q <= '0;
      grp_seg_last_q <= '0;
    end else if (clr_i) begin
      grp_valid_q <= '0;
      grp_base_q <= '0;
      grp_count_q <= '0;
      grp_lane_q <= '0;
      grp_beat_q <= '0;
      grp_link_q <= '0;
      grp_seg_last_q <= '0;
    end else begin
      if (r_valid_i) begin
        grp_beat_q[r_grp] <= grp_beat_q[r_grp] + 1'b1;
        if (r_i.last) begin
          grp_valid_q[r_grp] <= 1'b0;
        end
      end
      if (f_issue) begin
        grp_valid_q[grp_sel] <= 1'b1;
        grp_base_q[grp_sel] <= alloc_ptr_q;
        grp_count_q[grp_sel] <= f_count;
        grp_lane_q[grp_sel] <= sgl_mode ? {1'b0, f_off_q[4]} : f_off_q[4:3];
        grp_beat_q[grp_sel] <= '0;
        grp_link_q[grp_sel] <= f_link;
        grp_seg_last_q[grp_sel] <= f_pos_last & f_seg_last_q;
      end
    end
  end

  // Fetch pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_active_q <= 1'b0;
      f_wait_q <= 1'b0;
      f_dead_q <= 1'b0;
      f_seg_last_q <= 1'b0;
      f_pfn_q <= '0;
      f_pfn_next_q <= '0;
      f_pfn_ok_q <= 1'b0;
      f_off_q <= '0;
      f_need_q <= '0;
    end else if (clr_i) begin
      f_active_q <= 1'b0;
      f_wait_q <= 1'b0;
      f_dead_q <= 1'b0;
      f_seg_last_q <= 1'b0;
      f_pfn_q <= '0;
      f_pfn_next_q <= '0;
      f_pfn_ok_q <= 1'b0;
      f_off_q <= '0;
      f_need_q <= '0;
    end else begin
      f_pfn_next_q <= f_pfn_q + 1'b1;
      f_pfn_ok_q   <= 1'b1;
      if (job_valid_i && state_q == StIdle) begin
        f_active_q <= 1'b0;
        f_wait_q   <= 1'b0;
        f_dead_q   <= 1'b0;
      end else if (f_start) begin
        f_active_q <= 1'b1;
        f_wait_q <= 1'b0;
        f_dead_q <= 1'b0;
        f_pfn_q <= f_start_pfn;
        f_pfn_ok_q <= 1'b0;
        f_off_q <= f_start_off;
        f_need_q <= f_start_need;
        f_seg_last_q <= f_start_seg_last;
      end else if (f_issue) begin
        f_need_q <= f_need_q - f_data_count;
        {f_active_q, f_wait_q} <= 2'b10;
        if (f_link) begin
          f_wait_q <= 1'b1;
        end else if (f_need_q == f_data_count) begin
          f_active_q <= 1'b0;
        end
        f_off_q <= f_off_q + PageOffW'(f_bytes);
        if ((13'(f_off_q) + 13'(f_bytes)) == 13'(PageBytes)) begin
          f_pfn_q <= f_pfn_next_q;
          f_pfn_ok_q <= 1'b0;
        end
      end else if (f_follow) begin
        f_wait_q <= 1'b0;
        f_pfn_q <= f_follow_pfn;
        f_pfn_ok_q <= 1'b0;
        f_off_q <= f_follow_off;
        if (sgl_mode) begin
          f_need_q <= f_follow_need;
          f_seg_last_q <= f_follow_seg_last;
        end
      end else if (f_kill || fetch_err) begin
        f_dead_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Segment generator
  // --------------------------------------------------------------------------

  logic [31:0] cmd_rem_q;
  logic [RemW-1:0] chunk_rem_q;
  logic [ChunkW-1:0] chunk_idx_q;
  logic [31:0] ref_tag_q;
  logic in_chunk_q;
  kh_chunk_hdr_t hdr_q;
  ent_kind_e cur_kind_q;
  logic cur_sgl_end_q;
  logic [PfnW-1:0] cur_pfn_q;
  logic [PfnW-1:0] cur_pfn_next_q;
  logic [PageOffW-1:0] cur_off_q;
  logic [31:0] cur_rem_q;
  logic [RemW-1:0] len_q;
  logic seg_valid_q;
  kh_seg_t seg_q;
  logic seg_free;
  logic hold_valid;
  kh_rd_chunk_t hold;
  logic hold_pop;
  logic hold_ready;
  logic chunk_take;

  assign seg_free = ~seg_valid_q | seg_ready_i;

  // Segment length
  logic [RemW-1:0] calc_page;
  logic [RemW-1:0] calc_cmd;
  logic [RemW-1:0] calc_cur;
  logic [RemW-1:0] calc_len;

  always_comb begin
    calc_page = (cur_kind_q == EntBucket) ? RemW'(PageBytes) : RemW'(PageBytes) - RemW'(cur_off_q);
    calc_cmd  = (cmd_rem_q[31:RemW] != '0) ? RemMax : cmd_rem_q[RemW-1:0];
    calc_cur  = (cur_rem_q[31:RemW] != '0) ? RemMax : cur_rem_q[RemW-1:0];
    calc_len  = calc_page;
    if (chunk_rem_q < calc_len) calc_len = chunk_rem_q;
    if (calc_cmd < calc_len) calc_len = calc_cmd;
    if (calc_cur < calc_len) calc_len = calc_cur;
  end

  // Emit flags
  logic emit_last;
  logic emit_chunk_end;
  logic emit_ent_done;
  logic emit_page_end;

  assign emit_last = (cmd_rem_q == 32'(len_q));
  assign emit_chunk_end = (chunk_rem_q == len_q);
  assign emit_ent_done = (cur_rem_q == 32'(len_q));
  assign emit_page_end = (RemW'(cur_off_q) + len_q) == RemW'(PageBytes);

  // Chunk sizing
  logic chunk_full;
  logic [RemW-1:0] chunk_bytes;
  logic [RemW-1:0] chunk_data;
  logic [3:0] chunk_blocks;

  always_comb begin
    chunk_full   = (cmd_rem_q >= 32'(chunk_host));
    chunk_bytes  = chunk_full ? chunk_host : cmd_rem_q[RemW-1:0];
    chunk_blocks = 4'd0;
    if (job_q.fmt.lbads_4k) begin
      chunk_blocks = 4'd1;
    end else begin
      for (int unsigned k = 1; k <= 8; k++) begin
        if (chunk_bytes >= RemW'(520 * k)) chunk_blocks = 4'(k);
      end
    end
    chunk_data = carry_meta ? chunk_bytes - RemW'({chunk_blocks, 3'b000}) : chunk_bytes;
  end

  // Hold ready chunks from kh_media
  logic chunk_accept;

  assign chunk_accept = read_chunks & (state_q inside {StSize, StPages, StSeed, StLoad, StChunk,
                                                        StCalc, StEmit, StSettle, StDrop});
  assign chunk_ready_o = chunk_accept & hold_ready & (chunk_i.tag == job_q.tag);
  assign chunk_take = chunk_valid_i & chunk_ready_o;

  kh_fifo #(
      .T    (kh_rd_chunk_t),
      .Depth(2)
  ) u_hold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (chunk_take),
      .in_ready_o (hold_ready),
      .in_data_i  (chunk_i),
      .out_valid_o(hold_valid),
      .out_ready_i(hold_pop),
      .out_data_o (hold),
      .count_o    ()
  );

  // Abort on cancel, drain or a list fetch error
  assign abort = (cancel_q | drain_i | fetch_err) &
                 (state_q inside {StSize, StPages, StSeed, StLoad, StChunk, StCalc, StEmit});

  // Seed entries and fetch start
  logic [31:0] first_len;
  sgl_desc_t cmd_desc;

  assign first_len = 32'(PageBytes) - 32'(job_q.dptr1[PageOffW-1:0]);
  assign cmd_desc  = {job_q.dptr2, job_q.dptr1};

  // Decode the descriptor in the command
  logic [1:0] cmd_seed_count;
  ent_t cmd_seed;
  logic cmd_start;

  if (Cfg.sgl_en) begin : g_sgl_cmd
    logic cmd_link;

    assign cmd_link = (cmd_desc.dtype == SglSegment) || (cmd_desc.dtype == SglLastSegment);
    assign cmd_start = cmd_link & sgl_link_ok(
        cmd_desc.dtype, cmd_desc.subtype, cmd_desc.len, cmd_desc.addr[3:0]
    );
    assign cmd_seed_count = cmd_start ? 2'd0 : 2'd1;
    assign cmd_seed = sgl_entry(cmd_desc, cmd_link, 1'b1, job_q.to_host);
  end else begin : g_no_sgl_cmd
    logic unused_cmd_desc;
    assign unused_cmd_desc = ^cmd_desc;
    assign cmd_start = 1'b0;
    assign cmd_seed_count = '0;
    assign cmd_seed = '0;
  end

  always_comb begin
    seed_count = '0;
    seed = '0;
    f_start = 1'b0;
    f_start_pfn = '0;
    f_start_off = '0;
    f_start_need = '0;
    f_start_seg_last = 1'b0;
    if (state_q == StSeed && !abort) begin
      if (sgl_mode) begin
        seed_count = cmd_seed_count;
        seed[0] = cmd_seed;
        f_start = cmd_start;
        f_start_pfn = cmd_desc.addr[HaddrW-1:PageOffW];
        f_start_off = cmd_desc.addr[PageOffW-1:0];
        f_start_need = NeedW'(cmd_desc.len[31:4]);
        f_start_seg_last = (cmd_desc.dtype == SglLastSegment);
      end else begin
        // PRP1 may start anywhere in its page on a dword
        seed_count = 2'd1;
        seed[0].kind = EntData;
        seed[0].pfn = job_q.dptr1[HaddrW-1:PageOffW];
        seed[0].offset = job_q.dptr1[PageOffW-1:0];
        seed[0].len = first_len;
        if (job_q.dptr1[1:0] != 2'b00) begin
          seed[0] = bad_entry(ScPrpOffsetInvalid);
        end else if (!only_first_q) begin
          if (pages_q == 21'd1) begin
            seed_count = 2'd2;
            seed[1] = prp_entry(job_q.dptr2, 1'b0);
          end else if (job_q.dptr2[2:0] != 3'b000) begin
            seed_count = 2'd2;
            seed[1] = bad_entry(ScPrpOffsetInvalid);
          end else begin
            f_start = 1'b1;
            f_start_pfn = job_q.dptr2[HaddrW-1:PageOffW];
            f_start_off = job_q.dptr2[PageOffW-1:0];
            f_start_need = NeedW'(pages_q);
          end
        end
      end
    end
  end

  // Queue pointers
  assign alloc_count = f_issue ? f_count : CntW'(seed_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q <= '0;
      rd_ptr_q <= '0;
      alloc_ptr_q <= '0;
      used_q <= '0;
    end else if (clr_i || (job_valid_i && state_q == StIdle)) begin
      ent_valid_q <= '0;
      rd_ptr_q <= '0;
      alloc_ptr_q <= '0;
      used_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (ent_write[i]) begin
          ent_valid_q[i] <= 1'b1;
        end else if (pop && rd_ptr_q == EntryIdxW'(i)) begin
          ent_valid_q[i] <= 1'b0;
        end
      end
      alloc_ptr_q <= alloc_ptr_q + EntryIdxW'(alloc_count);
      used_q <= used_q + UsedW'(alloc_count) - UsedW'(pop);
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // Walk state
  logic load_ok;
  logic unsent_chunk;
  logic load_empty;
  logic [31:0] load_rem;

  assign pop = (state_q == StLoad) & ~abort & head_valid;
  assign load_empty = (head.kind == EntData || head.kind == EntBucket) && head.len == '0;
  assign load_ok = (head.kind == EntData || head.kind == EntBucket) && !load_empty;
  assign load_rem = head.len;
  assign unsent_chunk = read_chunks & in_chunk_q & (chunk_rem_q == hdr_q.host_bytes);
  assign hold_pop = (state_q == StChunk) & ~abort & read_chunks & hold_valid |
                    (state_q == StDrop) & seg_free & ~unsent_chunk & hold_valid;

  // Raise an error event
  logic err_raise;
  logic [7:0] err_sc;

  always_comb begin
    err_raise = 1'b0;
    err_sc = ScDataXferError;
    if (fetch_err && state_q inside {StSize, StPages, StSeed, StLoad, StChunk, StCalc, StEmit}) begin
      err_raise = 1'b1;
    end else if (pop) begin
      if (head.kind == EntBad) begin
        err_raise = 1'b1;
        err_sc = head.sc;
      end else if (load_empty && head.sgl_end && cmd_rem_q != '0) begin
        err_raise = 1'b1;
        err_sc = ScSglDataLenInvalid;
      end
    end else if (state_q == StEmit && seg_free && !abort && emit_ent_done && !emit_last &&
                 cur_sgl_end_q) begin
      err_raise = 1'b1;
      err_sc = ScSglDataLenInvalid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      cancel_q <= 1'b0;
      rel_q <= 1'b0;
      bind_q <= 1'b0;
      evt_q <= 1'b0;
      evt_status_q <= '0;
      settle_q <= '0;
      only_first_q <= 1'b0;
      rest_q <= '0;
      pages_q <= '0;
      cmd_rem_q <= '0;
      chunk_rem_q <= '0;
      chunk_idx_q <= '0;
      ref_tag_q <= '0;
      in_chunk_q <= 1'b0;
      cur_kind_q <= EntData;
      cur_sgl_end_q <= 1'b0;
      cur_pfn_q <= '0;
      cur_pfn_next_q <= '0;
      cur_off_q <= '0;
      cur_rem_q <= '0;
      len_q <= '0;
      seg_valid_q <= 1'b0;
      seg_q <= '0;
      hdr_q <= '0;
    end else if (clr_i) begin
      state_q <= StIdle;
      cancel_q <= 1'b0;
      rel_q <= 1'b0;
      bind_q <= 1'b0;
      evt_q <= 1'b0;
      evt_status_q <= '0;
      settle_q <= '0;
      only_first_q <= 1'b0;
      rest_q <= '0;
      pages_q <= '0;
      cmd_rem_q <= '0;
      chunk_rem_q <= '0;
      chunk_idx_q <= '0;
      ref_tag_q <= '0;
      in_chunk_q <= 1'b0;
      cur_kind_q <= EntData;
      cur_sgl_end_q <= 1'b0;
      cur_pfn_q <= '0;
      cur_pfn_next_q <= '0;
      cur_off_q <= '0;
      cur_rem_q <= '0;
      len_q <= '0;
      seg_valid_q <= 1'b0;
      seg_q <= '0;
      hdr_q <= '0;
    end else begin
      cur_pfn_next_q <= cur_pfn_q + 1'b1;
      cancel_q <= (state_q != StIdle) & cancel_i[job_q.tag];
      if (seg_ready_i) begin
        seg_valid_q <= 1'b0;
      end
      if (bind_ready_i) begin
        bind_q <= 1'b0;
      end
      if (evt_ready_i) begin
        evt_q <= 1'b0;
      end
      if (rel_i) begin
        rel_q <= 1'b1;
      end
      if (err_raise) begin
        evt_q <= 1'b1;
        evt_status_q <= '{
            dnr: (err_sc != ScDataXferError),
            more: 1'b0,
            crd: 2'b00,
            sct: SctGeneric,
            sc: err_sc
        };
      end

      unique case (state_q)
        StIdle: begin
          if (job_valid_i) begin
            state_q <= StSize;
            cancel_q <= 1'b0;
            rel_q <= 1'b0;
            bind_q <= job_i.to_host & ~job_i.fw_slot;
            cmd_rem_q <= job_i.host_len;
            chunk_idx_q <= '0;
            ref_tag_q <= job_i.ref_tag;
            in_chunk_q <= 1'b0;
          end
        end
        StSize: begin
          only_first_q <= (job_q.host_len <= first_len);
          rest_q <= job_q.host_len - first_len;
          state_q <= StPages;
        end
        StPages: begin
          pages_q <= 21'(rest_q[31:PageOffW]) + 21'(rest_q[PageOffW-1:0] != '0);
          state_q <= (cmd_rem_q == '0) ? StMark : StSeed;
        end
        StSeed: begin
          state_q <= StLoad;
        end
        StLoad: begin
          if (pop) begin
            if (head.kind == EntBad || (load_empty && head.sgl_end)) begin
              state_q <= StSettle;
            end else if (load_ok) begin
              cur_kind_q <= head.kind;
              cur_sgl_end_q <= head.sgl_end;
              cur_pfn_q <= (head.kind == EntBucket) ? '0 : head.pfn;
              cur_off_q <= (head.kind == EntBucket) ? '0 : head.offset;
              cur_rem_q <= load_rem;
              state_q <= in_chunk_q ? StCalc : StChunk;
            end
          end
        end
        StChunk: begin
          if (!abort && (!read_chunks || hold_valid)) begin
            in_chunk_q <= 1'b1;
            chunk_rem_q <= chunk_bytes;
            hdr_q <= '0;
            hdr_q.tag <= job_q.tag;
            hdr_q.walker <= WalkerW'(Index);
            hdr_q.chunk <= chunk_idx_q;
            hdr_q.last_chunk <= ~chunk_full | (cmd_rem_q == 32'(chunk_host));
            hdr_q.slot <= read_chunks ? hold.slot : job_q.fw_slot ? job_q.slot : '0;
            hdr_q.fw_slot <= job_q.fw_slot;
            hdr_q.to_host <= job_q.to_host;
            hdr_q.data_bytes <= chunk_data;
            hdr_q.host_bytes <= chunk_bytes;
            hdr_q.fmt <= job_q.fmt;
            hdr_q.pract <= job_q.pract;
            hdr_q.prchk <= job_q.prchk;
            hdr_q.ref_tag <= ref_tag_q;
            hdr_q.app_tag <= job_q.app_tag;
            hdr_q.app_mask <= job_q.app_mask;
            state_q <= StCalc;
          end
        end
        StCalc: begin
          len_q   <= calc_len;
          state_q <= StEmit;
        end
        StEmit: begin
          if (seg_free) begin
            seg_valid_q <= 1'b1;
            seg_q <= '0;
            seg_q.tag <= job_q.tag;
            seg_q.walker <= WalkerW'(Index);
            seg_q.pfn <= cur_pfn_q;
            seg_q.offset <= cur_off_q;
            seg_q.len <= len_q;
            seg_q.bit_bucket <= (cur_kind_q == EntBucket);
            seg_q.chunk_start <= (chunk_rem_q == hdr_q.host_bytes);
            seg_q.chunk_end <= emit_chunk_end;
            seg_q.last <= emit_last;
            seg_q.hdr <= hdr_q;
            cmd_rem_q <= cmd_rem_q - 32'(len_q);
            cur_rem_q <= cur_rem_q - 32'(len_q);
            chunk_rem_q <= chunk_rem_q - len_q;
            // A bit bucket has no address, so it stays at zero
            if (cur_kind_q == EntBucket) begin
              cur_off_q <= '0;
            end else if (emit_page_end) begin
              cur_off_q <= '0;
              cur_pfn_q <= cur_pfn_next_q;
            end else begin
              cur_off_q <= cur_off_q + PageOffW'(len_q);
            end
            if (emit_chunk_end) begin
              in_chunk_q  <= 1'b0;
              chunk_idx_q <= chunk_idx_q + 1'b1;
              ref_tag_q   <= ref_tag_q + ref_step;
            end
            if (emit_last) begin
              state_q <= StMark;
            end else if (emit_ent_done) begin
              state_q <= cur_sgl_end_q ? StSettle : StLoad;
            end else begin
              state_q <= emit_chunk_end ? StChunk : StCalc;
            end
          end
        end
        StSettle: begin
          // A read that stopped on its own error waits for the cancel, because
          // kh_media only stops handing over ready chunks once it sees it
          if (read_chunks && !cancel_q && !drain_i) begin
            settle_q <= ($clog2(SettleCycles + 1))'(SettleCycles);
          end else if (settle_q == '0) begin
            state_q <= StDrop;
          end else begin
            settle_q <= settle_q - 1'b1;
          end
        end
        StDrop: begin
          // Hand back each ready chunk that never started so its slot is freed,
          // the one already taken for a chunk without a segment first
          if (seg_free) begin
            if (unsent_chunk) begin
              in_chunk_q <= 1'b0;
              seg_valid_q <= 1'b1;
              seg_q <= '0;
              seg_q.tag <= job_q.tag;
              seg_q.walker <= WalkerW'(Index);
              seg_q.chunk_start <= 1'b1;
              seg_q.chunk_end <= 1'b1;
              seg_q.hdr <= hdr_q;
              seg_q.hdr.drop <= 1'b1;
            end else if (hold_valid) begin
              seg_valid_q <= 1'b1;
              seg_q <= '0;
              seg_q.tag <= job_q.tag;
              seg_q.walker <= WalkerW'(Index);
              seg_q.chunk_start <= 1'b1;
              seg_q.chunk_end <= 1'b1;
              seg_q.hdr.tag <= job_q.tag;
              seg_q.hdr.walker <= WalkerW'(Index);
              seg_q.hdr.chunk <= hold.chunk;
              seg_q.hdr.last_chunk <= hold.last_chunk;
              seg_q.hdr.slot <= hold.slot;
              seg_q.hdr.to_host <= 1'b1;
              seg_q.hdr.drop <= 1'b1;
            end else if (!chunk_take) begin
              // A chunk taken in this cycle is still dropped before the end mark
              state_q <= StMark;
            end
          end
        end
        StMark: begin
          if (seg_free) begin
            seg_valid_q <= 1'b1;
            seg_q <= '0;
            seg_q.tag <= job_q.tag;
            seg_q.walker <= WalkerW'(Index);
            seg_q.end_mark <= 1'b1;
            seg_q.hdr.tag <= job_q.tag;
            seg_q.hdr.walker <= WalkerW'(Index);
            seg_q.hdr.to_host <= job_q.to_host;
            seg_q.hdr.fw_slot <= job_q.fw_slot;
            state_q <= StWaitRel;
          end
        end
        StWaitRel: begin
          if ((rel_q || rel_i) && !(|groups_busy) && !ar_valid_q && !bind_q && !evt_q) begin
            state_q <= StIdle;
          end
        end
        default: begin
          state_q <= StIdle;
        end
      endcase

      // Stop at once on cancel, drain or an error
      if (abort || (err_raise && state_q inside {StLoad, StEmit})) begin
        state_q  <= StSettle;
        settle_q <= read_chunks ? ($clog2(SettleCycles + 1))'(SettleCycles) : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_i && state_q == StIdle) begin
      job_q <= job_i;
    end
  end

  // Fields used elsewhere or only in the other build
  logic unused_fields;
  assign unused_fields = ^{job_q.ref_tag, job_q.num_chunks, f_end[4:0], hold.walker, hold.tag,
                           grp_seg_last_q};

  assign free_o = (state_q == StIdle) & ~clr_i;
  assign seg_o = seg_q;
  assign seg_valid_o = seg_valid_q;
  assign bind_valid_o = bind_q;
  assign tag_o = job_q.tag;
  assign evt_valid_o = evt_q;
  assign evt_status_o = evt_status_q;
  assign busy_o = (state_q != StIdle) | seg_valid_q | ar_valid_q | (|grp_valid_q) | bind_q | evt_q;

`ifndef SYNTHESIS
  // Outputs hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_o && !seg_ready_i |=> seg_valid_o && $stable(
      seg_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  // Reserved slots never overflow and a fetch never runs past its group
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q <= UsedW'(Slots));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_issue |-> f_count != '0 && f_count <= CntW'(GroupMax));
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> grp_valid_q[r_grp]);

  // A new job only lands on an idle walker
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i |-> state_q == StIdle);

  // Release only after the end mark
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_i |-> state_q == StWaitRel);

  // Ready chunks come in chunk order
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StChunk && read_chunks && hold_valid |-> hold.chunk == chunk_idx_q);

  // Segments respect pages and chunks
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_o && !seg_o.end_mark && !seg_o.hdr.drop |->
    seg_o.len != '0 && (32'(seg_o.offset) + 32'(seg_o.len)) <= PageBytes);
`endif

endmodule

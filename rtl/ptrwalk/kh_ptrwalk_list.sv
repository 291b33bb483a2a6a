// PRP list and SGL segment fetch

module kh_ptrwalk_list
  import kh_pkg::*;
  import kh_ptrwalk_defs_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter int unsigned Index = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Job
    input logic                job_start_i,
    input kh_walk_job_t        job_i,
    input logic                sgl_mode_i,
    input logic                only_first_i,
    input logic         [20:0] pages_i,
    input logic                seed_i,
    input logic                fetch_en_i,
    input logic                ahead_i,

    // Entry count and seeds
    input  logic [UsedW-1:0] used_i,
    output logic [ CntW-1:0] alloc_count_o,
    output logic [      1:0] seed_count_o,
    output ent_t [      1:0] seed_o,
    output logic [HeldW-1:0] held_seed_o,
    output logic             quiet_o,

    // Data bytes of an arriving beat, and the bytes held in list order
    input  logic [HeldW-1:0] held_add_i,
    output logic [HeldW-1:0] held_add_o,

    // List rows and the head queue
    input  logic                     rd_en_i,
    input  logic     [QueueCntW-1:0] queue_count_i,
    output row_req_t                 row_req_o,
    input  row_rsp_t                 row_rsp_i,
    input  follow_t                  follow_i,

    // List reads
    output axi_ax_t ar_o,
    output logic    ar_valid_o,
    input  logic    ar_ready_i,
    input  axi_r_t  r_i,

    output logic busy_o
);

  logic [1:0] seed_count;
  ent_t [1:0] seed;

  // Fetch pointer and groups in flight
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
  logic [1:0][RowW-1:0] grp_row_q;
  logic [1:0][CntW-1:0] grp_count_q;
  logic [1:0][1:0] grp_lane_q;
  logic [1:0][1:0] grp_beat_q;
  logic [1:0] grp_link_q;
  logic [1:0] grp_seg_last_q;
  logic grp_sel;
  logic f_issue;
  logic [CntW-1:0] f_count;
  logic f_link;
  logic f_pos_last;
  logic [NeedW-1:0] f_data_count;
  logic [3:0] f_to_boundary;
  logic [3:0] f_room;
  logic [3:0] f_cap;
  logic [9:0] f_slots_in_page;
  logic [7:0] f_bytes;
  logic [7:0] f_end;
  logic f_follow;
  logic f_kill;
  logic f_pfn_ok_q;
  logic fetch_err;
  logic [RowW:0] f_rows;
  logic [RowW:0] rows_used_q;
  logic [RowW-1:0] alloc_row_q;

  // A group's slot stays taken after its last beat while its bytes wait for the
  // older group, so a third group never overtakes both
  logic [1:0] grp_early_q;
  logic [1:0] grp_busy;

  assign grp_busy = grp_valid_q | grp_early_q;
  assign grp_sel = grp_busy[0];

  // Size the next group. It is also cut at the reservations left, so that a
  // walker at a gate its entries cannot cover fills every place before it opens
  // the chunk anyway.
  assign f_room = (used_i >= UsedW'(Slots - GroupMax)) ? 4'(UsedW'(Slots) - used_i) : 4'(GroupMax);

  always_comb begin
    f_slots_in_page = 10'd512 - 10'(f_off_q[PageOffW-1:3]);
    f_link = 1'b0;
    f_pos_last = 1'b0;
    if (sgl_mode_i) begin
      f_to_boundary = 4'd8 - 4'(f_off_q[6:4]);
      f_cap = (f_room < f_to_boundary) ? f_room : f_to_boundary;
      f_count = (f_need_q < NeedW'(f_cap)) ? CntW'(f_need_q) : f_cap;
      f_pos_last = (NeedW'(f_count) == f_need_q);
      f_link = f_pos_last & ~f_seg_last_q;
      f_data_count = NeedW'(f_count);
      f_bytes = {f_count, 4'h0};
    end else begin
      f_to_boundary = 4'd8 - 4'(f_off_q[5:3]);
      f_cap = (f_room < f_to_boundary) ? f_room : f_to_boundary;
      f_count = (f_need_q < NeedW'(f_cap)) ? CntW'(f_need_q) : f_cap;
      // The last slot of a list page chains to the next page when more entries remain
      f_link = (f_need_q > NeedW'(f_slots_in_page)) && (10'(f_count) == f_slots_in_page);
      f_data_count = NeedW'(f_count) - NeedW'(f_link);
      f_bytes = {1'b0, f_count, 3'h0};
    end
    f_end = 8'(f_off_q[4:0]) + f_bytes - 1'b1;
  end

  // Fetch while no more than four entries are in hand, or further while the
  // walker waits at a chunk that its entries do not cover. The group's rows
  // must be free, because entries wait in them until their queue has room.
  logic f_ready;
  logic f_rows_fit;

  assign f_rows_fit = (RowW + 2)'(rows_used_q) + (RowW + 2)'(f_rows) <= (RowW + 2)'(Rows);
  assign f_ready = f_active_q & f_pfn_ok_q & ~f_wait_q & ~f_dead_q &
                   fetch_en_i & ~(&grp_busy) &
                   ((used_i <= UsedW'(RefillLevel)) | ahead_i) &
                   (f_room != '0) & f_rows_fit;

  // Offer the group straight from the fetch pointer. The AR stage of
  // kh_ptrwalk registers it, so the group is issued when that stage takes it.
  assign f_issue = f_ready & ar_ready_i;

  always_comb begin
    ar_o = '0;
    ar_o.id = HostIdW'({2'(Index), grp_sel});
    ar_o.addr = {f_pfn_q, f_off_q};
    ar_o.len = 8'(f_end[7:5]);
    ar_o.size = 3'd5;
    ar_o.burst = AxiBurstIncr;
    ar_o.cache = 4'b0000;
  end

  assign ar_valid_o = f_ready;

  // Place the arriving beat's entries in their group
  logic r_grp;
  logic [Lanes-1:0] prp_hit;
  logic [Lanes-1:0] prp_link;

  assign r_grp = r_i.id[0];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_prp
    kh_ptrwalk_prp_lane #(
        .Lane(lane)
    ) u_lane (
        .beat_i (grp_beat_q[r_grp]),
        .first_i(grp_lane_q[r_grp]),
        .count_i(grp_count_q[r_grp]),
        .link_i (grp_link_q[r_grp]),
        .hit_o  (prp_hit[lane]),
        .link_o (prp_link[lane])
    );
  end

  logic [Lanes-1:0] arr_hit;
  logic [Lanes-1:0] arr_link;

  if (Cfg.sgl_en) begin : g_sgl_place
    logic [1:0] sgl_hit;
    logic [1:0] sgl_link;

    // Two descriptors per beat
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      logic [4:0] pos;
      logic [4:0] idx;

      assign pos = 5'({grp_beat_q[r_grp], 1'b0}) + 5'(lane);
      assign idx = pos - 5'(grp_lane_q[r_grp]);
      assign sgl_hit[lane] = (pos >= 5'(grp_lane_q[r_grp])) & (idx < 5'(grp_count_q[r_grp]));
      assign sgl_link[lane] = grp_link_q[r_grp] & (idx == 5'(grp_count_q[r_grp]) - 5'd1);
    end

    assign arr_hit  = sgl_mode_i ? {2'b00, sgl_hit} : prp_hit;
    assign arr_link = sgl_mode_i ? {2'b00, sgl_link} : prp_link;
  end else begin : g_prp_place
    assign arr_hit  = prp_hit;
    assign arr_link = prp_link;
  end

  assign f_follow  = row_rsp_i.follow;
  assign f_kill    = row_rsp_i.kill;
  assign fetch_err = row_rsp_i.fetch_err;

  // Count the bytes of arriving entries in list order. Beats of one group
  // arrive in order, but the two groups of a walker may return in either order,
  // and the walker must not count bytes that sit behind a group still on its
  // way. The bytes of the younger group wait until the older one is complete.
  logic grp_old_q;
  logic [1:0][HeldW-1:0] pend_q;
  logic arr_old;
  logic arr_old_last;
  logic old_gone;

  assign arr_old = row_rsp_i.arr_valid & (r_grp == grp_old_q);
  assign arr_old_last = arr_old & r_i.last;
  assign held_add_o = (arr_old ? held_add_i : '0) + (arr_old_last ? pend_q[~r_grp] : '0);
  assign old_gone = ~grp_valid_q[grp_old_q] | arr_old_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_old_q <= 1'b0;
      grp_early_q <= '0;
      pend_q <= '0;
    end else if (clr_i || job_start_i) begin
      grp_old_q <= 1'b0;
      grp_early_q <= '0;
      pend_q <= '0;
    end else begin
      if (row_rsp_i.arr_valid && !arr_old) begin
        pend_q[r_grp] <= pend_q[r_grp] + held_add_i;
        if (r_i.last) begin
          grp_early_q[r_grp] <= 1'b1;
        end
      end
      if (arr_old_last) begin
        pend_q[~r_grp] <= '0;
        grp_early_q[~r_grp] <= 1'b0;
      end
      if (old_gone) begin
        if (grp_valid_q[~grp_old_q] && !(row_rsp_i.arr_valid && r_i.last && r_grp != grp_old_q)) begin
          grp_old_q <= ~grp_old_q;
        end else if (f_issue) begin
          grp_old_q <= grp_sel;
        end
      end
    end
  end

  // Group tracking
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_valid_q <= '0;
      grp_row_q <= '0;
      grp_count_q <= '0;
      grp_lane_q <= '0;
      grp_beat_q <= '0;
      grp_link_q <= '0;
      grp_seg_last_q <= '0;
    end else if (clr_i) begin
      grp_valid_q <= '0;
      grp_row_q <= '0;
      grp_count_q <= '0;
      grp_lane_q <= '0;
      grp_beat_q <= '0;
      grp_link_q <= '0;
      grp_seg_last_q <= '0;
    end else begin
      if (row_rsp_i.arr_valid) begin
        grp_beat_q[r_grp] <= grp_beat_q[r_grp] + 1'b1;
        grp_row_q[r_grp]  <= grp_row_q[r_grp] + 1'b1;
        if (r_i.last) begin
          grp_valid_q[r_grp] <= 1'b0;
        end
      end
      if (f_issue) begin
        grp_valid_q[grp_sel] <= 1'b1;
        grp_row_q[grp_sel] <= alloc_row_q;
        grp_count_q[grp_sel] <= f_count;
        grp_lane_q[grp_sel] <= sgl_mode_i ? {1'b0, f_off_q[4]} : f_off_q[4:3];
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
      if (job_start_i) begin
        f_active_q <= 1'b0;
        f_wait_q   <= 1'b0;
        f_dead_q   <= 1'b0;
      end else if (seed_i && f_start) begin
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
        f_pfn_q <= follow_i.pfn;
        f_pfn_ok_q <= 1'b0;
        f_off_q <= follow_i.offset;
        if (sgl_mode_i) begin
          f_need_q <= follow_i.need;
          f_seg_last_q <= follow_i.seg_last;
        end
      end else if (f_kill || fetch_err) begin
        f_dead_q <= 1'b1;
      end
    end
  end


  // Seed entries and fetch start
  logic [31:0] first_len;
  sgl_desc_t cmd_desc;

  assign first_len = 32'(PageBytes) - 32'(job_i.dptr1[PageOffW-1:0]);
  assign cmd_desc  = {job_i.dptr2, job_i.dptr1};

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
    assign cmd_seed = sgl_entry(cmd_desc, cmd_link, 1'b1, job_i.to_host);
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
    begin
      if (sgl_mode_i) begin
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
        seed[0].pfn = job_i.dptr1[HaddrW-1:PageOffW];
        seed[0].offset = job_i.dptr1[PageOffW-1:0];
        seed[0].len = first_len;
        if (job_i.dptr1[1:0] != 2'b00) begin
          seed[0] = bad_entry(ScPrpOffsetInvalid);
        end else if (!only_first_i) begin
          if (pages_i == 21'd1) begin
            seed_count = 2'd2;
            seed[1] = prp_entry(job_i.dptr2, 1'b0);
          end else if (job_i.dptr2[2:0] != 3'b000) begin
            seed_count = 2'd2;
            seed[1] = bad_entry(ScPrpOffsetInvalid);
          end else begin
            f_start = 1'b1;
            f_start_pfn = job_i.dptr2[HaddrW-1:PageOffW];
            f_start_off = job_i.dptr2[PageOffW-1:0];
            f_start_need = NeedW'(pages_i);
          end
        end
      end
    end
  end

  // Reserve queue places for a group or the seeds
  assign alloc_count_o = f_issue ? f_count : seed_i ? CntW'(seed_count) : '0;
  assign seed_count_o  = seed_count;
  assign seed_o        = seed;

  // Count the data bytes of the seeds
  always_comb begin
    held_seed_o = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      if (seed_i && 2'(i) < seed_count) begin
        held_seed_o = held_seed_o + HeldW'(held_len(seed[i].kind, seed[i].len));
      end
    end
  end

  // The fetch has stopped when nothing is in flight and nothing more may be
  // read, because the command's entries have all been read or every
  // reservation is taken
  assign quiet_o = ~(|grp_valid_q) & ~(f_active_q & ~f_dead_q & (f_wait_q | (f_room != '0)));

  // --------------------------------------------------------------------------
  // Row records and the read pointer
  // --------------------------------------------------------------------------

  // A row holds one beat of a group. Its record names the lanes that belong to
  // the group and marks the beat's arrival.
  logic [Rows-1:0] rec_arrived_q;
  logic [Rows-1:0][LaneW-1:0] rec_first_q;
  logic [Rows-1:0][LaneW-1:0] rec_last_q;
  logic [Rows-1:0] rec_link_q;
  logic [Rows-1:0] rec_end_q;
  logic [RowW-1:0] rd_row_q;
  logic [LaneW-1:0] rd_lane_q;
  logic [InflightW-1:0] inflight_q;
  logic [LaneW-1:0] f_first_lane;
  logic [LaneW-1:0] f_last_lane;
  logic [LaneW-1:0] rd_lane;
  logic rd_row_done;
  logic rd_take;
  logic job_reset;

  assign job_reset = job_start_i;

  // Find the rows and lanes of the next group
  assign f_rows = (RowW + 1)'(f_end[7:5]) + 1'b1;
  assign f_first_lane = sgl_mode_i ? {1'b0, f_off_q[4]} : f_off_q[4:3];
  assign f_last_lane = sgl_mode_i ? {1'b0, f_end[4]} : f_end[4:3];

  // Start each row at its first lane
  assign rd_lane = (rd_lane_q > rec_first_q[rd_row_q]) ? rd_lane_q : rec_first_q[rd_row_q];
  assign rd_row_done = (rd_lane == rec_last_q[rd_row_q]);
  assign rd_take = row_rsp_i.rd_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_arrived_q <= '0;
      rec_first_q <= '0;
      rec_last_q <= '0;
      rec_link_q <= '0;
      rec_end_q <= '0;
      rd_row_q <= '0;
      rd_lane_q <= '0;
      alloc_row_q <= '0;
      rows_used_q <= '0;
      inflight_q <= '0;
    end else if (clr_i || job_reset) begin
      rec_arrived_q <= '0;
      rec_first_q <= '0;
      rec_last_q <= '0;
      rec_link_q <= '0;
      rec_end_q <= '0;
      rd_row_q <= '0;
      rd_lane_q <= '0;
      alloc_row_q <= '0;
      rows_used_q <= '0;
      inflight_q <= '0;
    end else begin
      // Reserve the rows of a group at its issue
      for (int unsigned row = 0; row < Rows; row++) begin
        logic [RowW-1:0] row_off;
        row_off = RowW'(row) - alloc_row_q;
        if (f_issue && ((RowW + 1)'(row_off) < f_rows)) begin
          rec_arrived_q[row] <= 1'b0;
          rec_first_q[row] <= (row_off == '0) ? f_first_lane : '0;
          rec_last_q[row] <= ((RowW + 1)'(row_off) == f_rows - 1'b1) ? f_last_lane :
                             sgl_mode_i ? LaneW'(1) : LaneW'(Lanes - 1);
          rec_link_q[row] <= ((RowW + 1)'(row_off) == f_rows - 1'b1) & f_link;
          rec_end_q[row] <= ((RowW + 1)'(row_off) == f_rows - 1'b1) & f_pos_last & f_seg_last_q;
        end
      end
      if (f_issue) begin
        alloc_row_q <= alloc_row_q + RowW'(f_rows);
      end

      // Mark a row when its beat arrives
      if (row_rsp_i.arr_valid) begin
        rec_arrived_q[grp_row_q[r_grp]] <= 1'b1;
      end

      // Step the read pointer, and free a row after its last lane
      if (rd_take) begin
        if (rd_row_done) begin
          rd_row_q <= rd_row_q + 1'b1;
          rd_lane_q <= '0;
          rec_arrived_q[rd_row_q] <= 1'b0;
        end else begin
          rd_lane_q <= rd_lane + 1'b1;
        end
      end
      rows_used_q <= rows_used_q + (f_issue ? f_rows : '0) - (RowW + 1)'(rd_take & rd_row_done);
      inflight_q  <= inflight_q + InflightW'(rd_take) - InflightW'(row_rsp_i.push);
    end
  end

  // Move the next entry toward the queue while the queue has room for it
  always_comb begin
    row_req_o = '0;
    row_req_o.arr_row = grp_row_q[r_grp];
    row_req_o.arr_hit = arr_hit;
    row_req_o.arr_link = arr_link;
    row_req_o.rd_req = rd_en_i & rec_arrived_q[rd_row_q] &
                       ((QueueCntW + 1)'(queue_count_i) + (QueueCntW + 1)'(inflight_q) <
                        (QueueCntW + 1)'(QueueDepth));
    row_req_o.rd_row = rd_row_q;
    row_req_o.rd_lane = rd_lane;
    row_req_o.rd_link = rd_row_done & rec_link_q[rd_row_q];
    row_req_o.rd_end = rd_row_done & rec_end_q[rd_row_q];
    row_req_o.sgl = sgl_mode_i;
    row_req_o.to_host = job_i.to_host;
  end

  // Fields used only in the other build or elsewhere
  logic unused_fields;
  assign unused_fields = ^{f_end[2:0], grp_seg_last_q, job_i, r_i};

  assign busy_o = (|grp_valid_q) | (inflight_q != '0);

`ifndef SYNTHESIS
  // A group never takes more places or rows than are left
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_issue |-> (RowW + 2)'(rows_used_q) + (RowW + 2)'(f_rows) <= (RowW + 2)'(Rows));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_issue |-> 32'(used_i) + 32'(f_count) <= Slots);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_issue |-> f_rows <= (RowW + 1)'(GroupRowsMax));

  // Rows are read only after their beat, and never beyond the reserved ones
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_req_o.rd_req |-> rows_used_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_take |-> row_req_o.rd_req);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_rsp_i.arr_valid |-> !rec_arrived_q[grp_row_q[r_grp]]);

  // Reads in flight and the queue never pass its depth
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(queue_count_i) + 32'(inflight_q) <= QueueDepth);

  // A fetch never runs past its group, and R only comes for a group in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_issue |-> f_count != '0 && f_count <= CntW'(GroupMax));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_rsp_i.arr_valid |-> grp_valid_q[r_grp]);

  // The older group is always one in flight while any is, and a group's
  // waiting bytes are counted before it is reused
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i || job_start_i)
    (|grp_valid_q) |-> grp_valid_q[grp_old_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i || job_start_i)
    f_issue |-> pend_q[grp_sel] == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_ready_i |-> ar_valid_o);
`endif

endmodule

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

    // Entry queue
    input  logic [EntryIdxW-1:0] alloc_ptr_i,
    input  logic [    UsedW-1:0] used_i,
    output logic [     CntW-1:0] alloc_count_o,
    output logic [    Slots-1:0] ent_write_o,
    output ent_t [    Slots-1:0] ent_wdata_o,
    output logic [    HeldW-1:0] held_add_o,
    output logic                 quiet_o,

    // List reads
    output axi_ax_t ar_o,
    output logic    ar_valid_o,
    input  logic    ar_ready_i,
    input  logic    r_valid_i,
    input  axi_r_t  r_i,
    output logic    fetch_err_o,

    output logic busy_o
);

  logic [1:0] seed_count;
  ent_t [1:0] seed;
  logic [Slots-1:0] ent_write;
  ent_t [Slots-1:0] ent_wdata;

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

  assign grp_sel = grp_valid_q[0];

  // Size the next group
  always_comb begin
    f_slots_in_page = 10'd512 - 10'(f_off_q[PageOffW-1:3]);
    f_link = 1'b0;
    f_pos_last = 1'b0;
    if (sgl_mode_i) begin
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
  assign f_issue = f_active_q & f_pfn_ok_q & ~f_wait_q & ~f_dead_q &
                   fetch_en_i & ~(&grp_valid_q) &
                   ~ar_valid_q &
                   (used_i <= UsedW'(RefillLevel)) &
                   ((used_i + UsedW'(f_count)) <= UsedW'(Slots));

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
          desc[lane], sgl_link[lane], last_pos & grp_seg_last_q[r_grp], job_i.to_host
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
        assign lane_hit[lane] = sgl_mode_i ? sgl_hit[lane] : prp_hit[lane];
        assign lane_slot[lane] = sgl_mode_i ? sgl_slot[lane] : prp_slot[lane];
        assign lane_ent[lane] = sgl_mode_i ? sgl_ent[lane] : prp_ent[lane];
        assign lane_link[lane] = sgl_mode_i ? sgl_link[lane] : prp_link[lane];
        assign lane_follow[lane] = sgl_mode_i ? sgl_ok[lane] : prp_ok[lane];
        assign lane_pfn[lane] = sgl_mode_i ? desc[lane].addr[HaddrW-1:PageOffW] :
                                           r_i.data[64*lane+PageOffW+:PfnW];
        assign lane_off[lane] = sgl_mode_i ? desc[lane].addr[PageOffW-1:0] : '0;
        assign lane_need[lane] = NeedW'(desc[lane].len[31:4]);
        assign lane_seg_last[lane] = (desc[lane].dtype == SglLastSegment);
      end else begin : g_prp_only
        assign lane_hit[lane] = ~sgl_mode_i & prp_hit[lane];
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
        ent_write[alloc_ptr_i+EntryIdxW'(i)] = 1'b1;
        ent_wdata[alloc_ptr_i+EntryIdxW'(i)] = seed[i];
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

  assign fetch_err_o = r_valid_i & r_err;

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
        grp_base_q[grp_sel] <= alloc_ptr_i;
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
        if (sgl_mode_i) begin
          f_need_q <= f_follow_need;
          f_seg_last_q <= f_follow_seg_last;
        end
      end else if (f_kill || fetch_err_o) begin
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
    if (seed_i) begin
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
  assign alloc_count_o = f_issue ? f_count : CntW'(seed_count);

  // Count the data bytes written into the queue
  always_comb begin
    held_add_o = '0;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      if (r_take && lane_hit[lane]) begin
        held_add_o = held_add_o + HeldW'(held_len(lane_ent[lane].kind, lane_ent[lane].len));
      end
    end
    for (int unsigned i = 0; i < 2; i++) begin
      if (2'(i) < seed_count) begin
        held_add_o = held_add_o + HeldW'(held_len(seed[i].kind, seed[i].len));
      end
    end
  end

  // The fetch has stopped when nothing is in flight and nothing more may be read
  assign quiet_o = ~(|grp_valid_q) & ~ar_valid_q &
                   ~(f_active_q & ~f_dead_q & (f_wait_q | (used_i <= UsedW'(RefillLevel))));

  // Fields used only in the other build or elsewhere
  logic unused_fields;
  assign unused_fields = ^{f_end[4:0], grp_seg_last_q, job_i};

  assign ent_write_o = ent_write;
  assign ent_wdata_o = ent_wdata;
  assign busy_o = ar_valid_q | (|grp_valid_q);

`ifndef SYNTHESIS
  // A fetch never runs past its group, and R only comes for a group in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_issue |-> f_count != '0 && f_count <= CntW'(GroupMax));
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> grp_valid_q[r_grp]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));
`endif

endmodule

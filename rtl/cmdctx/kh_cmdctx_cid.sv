// Command ID table

module kh_cmdctx_cid
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter int unsigned Ways = 4,
    parameter int unsigned Sets = 2 * Cfg.num_tags / Ways,
    localparam int unsigned SetW = $clog2(Sets),
    localparam int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Entry lookup issued with the entry hand-off
    input  logic            lk_req_i,
    input  logic [QidW-1:0] lk_sqid_i,
    input  logic [CidW-1:0] lk_cid_i,
    output logic [SetW-1:0] lk_set_o,
    output logic            lk_gnt_o,
    input  logic            lk_hold_i,
    input  logic            lk_cap_i,

    // Compare for the entry in the second stage
    input  logic [QidW-1:0] cmp_sqid_i,
    input  logic [CidW-1:0] cmp_cid_i,
    input  logic [SetW-1:0] cmp_set_i,
    output logic            cmp_dup_o,
    output logic            cmp_free_o,
    output logic [WayW-1:0] cmp_way_o,

    // Insert from the commit stage
    input logic            ins_pend_i,
    input logic            ins_busy_i,
    input logic            ins_commit_i,
    input logic [SetW-1:0] ins_set_i,
    input logic [WayW-1:0] ins_way_i,
    input logic [QidW-1:0] ins_sqid_i,
    input logic [CidW-1:0] ins_cid_i,
    input logic [TagW-1:0] ins_tag_i,

    // Free at retire
    input logic            free_i,
    input logic [SetW-1:0] free_set_i,
    input logic [WayW-1:0] free_way_i,

    // Abort lookup
    input  logic            ab_req_i,
    input  logic [QidW-1:0] ab_sqid_i,
    input  logic [CidW-1:0] ab_cid_i,
    output logic            ab_gnt_o,
    output logic            ab_rsp_valid_o,
    output logic            ab_hit_o,
    output logic [TagW-1:0] ab_tag_o,

    output logic busy_o
);

  // Entries inserted after a lookup read are compared from this history
  localparam int unsigned Hist = 3;

  typedef struct packed {
    logic [QidW-1:0] sqid;
    logic [CidW-1:0] cid;
    logic [TagW-1:0] tag;
  } cid_ent_t;

  typedef struct packed {
    logic            valid;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
    logic [QidW-1:0] sqid;
    logic [CidW-1:0] cid;
    logic [TagW-1:0] tag;
  } cid_rec_t;

  localparam int unsigned EntW = $bits(cid_ent_t);

  logic     [Sets-1:0][Ways-1:0] valid_q;
  logic     [Sets-1:0][Ways-1:0] valid_d;

  logic                          ram_en;
  logic                          ram_we;
  logic     [SetW-1:0]           ram_addr;
  cid_ent_t                      ram_wdata;
  cid_ent_t                      ram_rdata [Ways];

  cid_ent_t                      lk_data_q [Ways];
  cid_ent_t                      ab_data_q [Ways];
  cid_rec_t                      hist_q    [Hist];

  logic                          ab_read;
  logic                          ab_rd_q;
  logic                          ab_cmp_q;
  logic     [QidW-1:0]           ab_sqid_q;
  logic     [CidW-1:0]           ab_cid_q;
  logic     [SetW-1:0]           ab_set_q;

  // Hash SQID and CID into a set
  function automatic logic [SetW-1:0] set_of(logic [QidW-1:0] sqid, logic [CidW-1:0] cid);
    logic [CidW+QidW-1:0] key;
    logic [SetW-1:0] set;
    key = {sqid[3:0], sqid[7:4], cid};
    set = '0;
    for (int i = 0; i < CidW + QidW; i++) begin
      set[i%SetW] = set[i%SetW] ^ key[i];
    end
    return set;
  endfunction

  assign lk_set_o = set_of(lk_sqid_i, lk_cid_i);

  // Share the single port: insert first, then abort, then the entry
  assign ab_read  = ab_req_i && !ins_busy_i && !lk_hold_i && !ab_rd_q && !ab_cmp_q;
  assign ab_gnt_o = ab_read;
  assign lk_gnt_o = !ins_busy_i && !(ab_req_i && !lk_hold_i && !ab_rd_q && !ab_cmp_q);

  always_comb begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = lk_set_o;
    if (ins_commit_i) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = ins_set_i;
    end else if (ab_read) begin
      ram_en   = 1'b1;
      ram_addr = set_of(ab_sqid_i, ab_cid_i);
    end else if (lk_req_i) begin
      ram_en = 1'b1;
    end
  end

  assign ram_wdata = '{sqid: ins_sqid_i, cid: ins_cid_i, tag: ins_tag_i};

  // One single-port RAM per way
  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic [EntW-1:0] rdata;

    kh_sram_sp #(
        .Width(EntW),
        .Depth(Sets)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (ram_en && (!ram_we || ins_way_i == WayW'(w))),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(rdata)
    );

    assign ram_rdata[w] = cid_ent_t'(rdata);
  end

  // Register read data for the entry and the abort
  always_ff @(posedge clk_i) begin
    if (lk_cap_i) begin
      lk_data_q <= ram_rdata;
    end
    if (ab_rd_q) begin
      ab_data_q <= ram_rdata;
    end
  end

  // Compare the entry against ways and history
  always_comb begin
    logic [Ways-1:0] rec_way;
    logic [Ways-1:0] used;
    cmp_dup_o = 1'b0;
    rec_way   = '0;
    used      = valid_q[cmp_set_i];
    for (int h = 0; h < Hist; h++) begin
      if (hist_q[h].valid && hist_q[h].set == cmp_set_i) begin
        rec_way[hist_q[h].way] = 1'b1;
      end
      if (hist_q[h].valid && hist_q[h].sqid == cmp_sqid_i && hist_q[h].cid == cmp_cid_i) begin
        cmp_dup_o = 1'b1;
      end
    end
    for (int w = 0; w < Ways; w++) begin
      if (valid_q[cmp_set_i][w] && !rec_way[w] && lk_data_q[w].sqid == cmp_sqid_i &&
          lk_data_q[w].cid == cmp_cid_i) begin
        cmp_dup_o = 1'b1;
      end
    end
    if (ins_pend_i && ins_sqid_i == cmp_sqid_i && ins_cid_i == cmp_cid_i) begin
      cmp_dup_o = 1'b1;
    end
    if (ins_pend_i && ins_set_i == cmp_set_i) begin
      used[ins_way_i] = 1'b1;
    end
    cmp_free_o = ~&used;
    cmp_way_o  = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!used[w]) begin
        cmp_way_o = WayW'(w);
      end
    end
  end

  // Compare the abort against ways and history
  always_comb begin
    logic [Ways-1:0] rec_way;
    ab_hit_o = 1'b0;
    ab_tag_o = '0;
    rec_way  = '0;
    for (int h = 0; h < Hist; h++) begin
      if (hist_q[h].valid && hist_q[h].set == ab_set_q) begin
        rec_way[hist_q[h].way] = 1'b1;
      end
      if (hist_q[h].valid && hist_q[h].sqid == ab_sqid_q && hist_q[h].cid == ab_cid_q) begin
        ab_hit_o = 1'b1;
        ab_tag_o = hist_q[h].tag;
      end
    end
    for (int w = 0; w < Ways; w++) begin
      if (valid_q[ab_set_q][w] && !rec_way[w] && ab_data_q[w].sqid == ab_sqid_q &&
          ab_data_q[w].cid == ab_cid_q) begin
        ab_hit_o = 1'b1;
        ab_tag_o = ab_data_q[w].tag;
      end
    end
  end

  assign ab_rsp_valid_o = ab_cmp_q;

  // Abort lookup steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ab_rd_q  <= 1'b0;
      ab_cmp_q <= 1'b0;
    end else if (clr_i) begin
      ab_rd_q  <= 1'b0;
      ab_cmp_q <= 1'b0;
    end else begin
      ab_rd_q  <= ab_read;
      ab_cmp_q <= ab_rd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ab_read) begin
      ab_sqid_q <= ab_sqid_i;
      ab_cid_q  <= ab_cid_i;
      ab_set_q  <= set_of(ab_sqid_i, ab_cid_i);
    end
  end

  // Track valid ways
  always_comb begin
    valid_d = valid_q;
    if (free_i) begin
      valid_d[free_set_i][free_way_i] = 1'b0;
    end
    if (ins_commit_i) begin
      valid_d[ins_set_i][ins_way_i] = 1'b1;
    end
  end

  // Keep the last inserts, dropped when their way is freed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int h = 0; h < Hist; h++) begin
        hist_q[h] <= '0;
      end
    end else if (clr_i) begin
      valid_q <= '0;
      for (int h = 0; h < Hist; h++) begin
        hist_q[h] <= '0;
      end
    end else begin
      valid_q <= valid_d;
      for (int h = 0; h < Hist; h++) begin
        cid_rec_t rec;
        if (ins_commit_i) begin
          rec = (h == 0) ?
          '{
              valid: 1'b1,
              set: ins_set_i,
              way: ins_way_i,
              sqid: ins_sqid_i,
              cid: ins_cid_i,
              tag: ins_tag_i
          }
          : hist_q[h-1];
        end else begin
          rec = hist_q[h];
        end
        if (free_i && rec.set == free_set_i && rec.way == free_way_i) begin
          rec.valid = 1'b0;
        end
        hist_q[h] <= rec;
      end
    end
  end

  assign busy_o = ab_rd_q || ab_cmp_q;

`ifndef SYNTHESIS
  // One access per cycle on the port
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ab_gnt_o && lk_gnt_o && lk_req_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ins_commit_i |-> ins_busy_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ins_busy_i |-> !lk_gnt_o && !ab_gnt_o);

  // Inserts go to a free way and frees to a used one
  assert property (@(posedge clk_i) disable iff (!rst_ni) ins_commit_i |-> !valid_q[ins_set_i][ins_way_i]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_i |-> valid_q[free_set_i][free_way_i]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_i && ins_commit_i |-> !(free_set_i == ins_set_i && free_way_i == ins_way_i));

  // Held lookup data is not overwritten
  assert property (@(posedge clk_i) disable iff (!rst_ni) lk_hold_i |-> !ab_gnt_o);
`endif

endmodule

// Command tag pool conservation

module fv_cmdctx_tags
  import kh_pkg::*;
#(
    localparam kh_cfg_t Cfg = '{
        num_queues: 2,
        num_tags: 6,
        admin_tags: 2,
        fetch_slots: 2,
        fetch_max: 2,
        walkers: 2,
        rd_tags: 4,
        rd_tags_per_walker: 1,
        wr_bursts: 4,
        banks: 4,
        bank_rows: 8,
        slots: 4,
        rd_slot_cap: 3,
        wr_slot_cap: 3,
        fw_slot_cap: 1,
        walker_reserve: 1,
        rd_lookahead: 2,
        vectors: 2,
        namespaces: 1,
        mdts_default: 7,
        cpl_merge: 2,
        port_queue: 2,
        pi_en: 1'b0,
        sgl_en: 1'b0
    },
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned AdmTags = Cfg.admin_tags
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        clr_i,
    input logic        io_take_i,
    input logic        adm_take_i,
    input kh_tag_ret_t tag_ret_i,
    input logic        tag_ret_valid_i
);

  logic            io_valid;
  logic [TagW-1:0] io_tag;
  logic            adm_valid;
  logic [TagW-1:0] adm_tag;
  logic            tag_ret_ready;

  kh_cmdctx_tags #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .io_valid_o     (io_valid),
      .io_tag_o       (io_tag),
      .io_take_i      (io_take_i),
      .adm_valid_o    (adm_valid),
      .adm_tag_o      (adm_tag),
      .adm_take_i     (adm_take_i),
      .tag_ret_i      (tag_ret_i),
      .tag_ret_valid_i(tag_ret_valid_i),
      .tag_ret_ready_o(tag_ret_ready)
  );

  logic init_q = 1'b1;
  logic [NumTags-1:0] out_q;
  logic io_take;
  logic adm_take;
  logic ret;

  // Start in reset
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Tags are taken only while offered, and the clear stops every taker.
  // Only a tag that is out comes back, which the kh_cpl proof shows for its
  // returns.
  always_comb begin
    if (init_q) assume (!rst_ni);
    if (io_take_i) assume (io_valid && !clr_i);
    if (adm_take_i) assume (adm_valid && !clr_i);
    if (tag_ret_valid_i) assume (32'(tag_ret_i.tag) < NumTags && out_q[tag_ret_i.tag]);
  end

  assign io_take = io_take_i && io_valid;
  assign adm_take = adm_take_i && adm_valid;
  assign ret = tag_ret_valid_i && tag_ret_ready;

  // Track the tags held by commands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (clr_i) begin
      out_q <= '0;
    end else begin
      if (ret) begin
        out_q[tag_ret_i.tag] <= 1'b0;
      end
      if (io_take) begin
        out_q[io_tag] <= 1'b1;
      end
      if (adm_take) begin
        out_q[adm_tag] <= 1'b1;
      end
    end
  end

  // Count the cycles in which a kind has a tag at home but offers none
  logic [2:0] io_wait_q;
  logic [2:0] adm_wait_q;
  logic io_home;
  logic adm_home;

  assign io_home  = ~&out_q[NumTags-1:AdmTags];
  assign adm_home = ~&out_q[AdmTags-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_wait_q  <= '0;
      adm_wait_q <= '0;
    end else begin
      io_wait_q  <= (io_home && !io_valid && !clr_i) ? io_wait_q + 1'b1 : '0;
      adm_wait_q <= (adm_home && !adm_valid && !clr_i) ? adm_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // An offered tag is of its kind and held by no command
      offer_free :
      assert ((!io_valid || (32'(io_tag) >= AdmTags && 32'(io_tag) < NumTags &&
                                          !out_q[io_tag])) &&
                           (!adm_valid || (32'(adm_tag) < AdmTags && !out_q[adm_tag])));

      // A tag that no command holds is offered after at most one idle cycle
      offer_bound : assert (io_wait_q <= 3'd1 && adm_wait_q <= 3'd1);
    end
  end

endmodule

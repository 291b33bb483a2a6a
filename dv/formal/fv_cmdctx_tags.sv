// Command tag pool conservation

module fv_cmdctx_tags
  import kh_pkg::*;
#(
    localparam kh_cfg_t Cfg = fv_pkg::fv_cfg(
        .num_tags(6),
        .admin_tags(2),
        .walkers(2),
        .walker_reserve(1)
    ),
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned AdmTags = Cfg.admin_tags,
    localparam int unsigned IoTags = NumTags - AdmTags
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   clr_i,
    input logic                   io_take_i,
    input logic                   adm_take_i,
    input kh_tag_ret_t            tag_ret_i,
    input logic                   tag_ret_valid_i,
    input logic                   dirty_i,
    input logic        [TagW-1:0] dirty_tag_i,
    input logic                   pi_chunk_in_i,
    input logic                   pi_chunk_out_i,
    input logic                   buf_chunk_out_i,
    input logic                   buf_fill_out_i,
    input logic                   media_fill_out_i
);

  logic            io_valid;
  logic [TagW-1:0] io_tag;
  logic            io_next;
  logic            adm_valid;
  logic [TagW-1:0] adm_tag;
  logic            tag_ret_ready;
  logic            fence_busy;

  kh_cmdctx_tags #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .io_valid_o     (io_valid),
      .io_tag_o       (io_tag),
      .io_take_i      (io_take_i),
      .io_next_o      (io_next),
      .adm_valid_o    (adm_valid),
      .adm_tag_o      (adm_tag),
      .adm_take_i     (adm_take_i),
      .tag_ret_i      (tag_ret_i),
      .tag_ret_valid_i(tag_ret_valid_i),
      .tag_ret_ready_o(tag_ret_ready),
      .dirty_i        (dirty_i),
      .dirty_tag_i    (dirty_tag_i),
      .pi_chunk_in_i   (pi_chunk_in_i),
      .pi_chunk_out_i  (pi_chunk_out_i),
      .buf_chunk_out_i (buf_chunk_out_i),
      .buf_fill_out_i  (buf_fill_out_i),
      .media_fill_out_i(media_fill_out_i),
      .drain_i         (1'b0),
      .fence_busy_o    (fence_busy)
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
  // returns. The retire stage marks a cancelled Write's tag while the command
  // holds it, and before kh_cpl can return it.
  always_comb begin
    if (init_q) assume (!rst_ni);
    if (io_take_i) assume (io_valid && !clr_i);
    if (adm_take_i) assume (adm_valid && !clr_i);
    if (tag_ret_valid_i) assume (32'(tag_ret_i.tag) < NumTags && out_q[tag_ret_i.tag]);
    if (dirty_i) begin
      assume (32'(dirty_tag_i) >= AdmTags && 32'(dirty_tag_i) < NumTags && out_q[dirty_tag_i]);
      assume (!clr_i && !(tag_ret_valid_i && tag_ret_i.tag == dirty_tag_i));
    end
  end

  assign io_take = io_take_i && io_valid;
  assign adm_take = adm_take_i && adm_valid;
  assign ret = tag_ret_valid_i && tag_ret_ready;

  // Track the tags held by commands and the marks of cancelled Writes
  logic [NumTags-1:0] mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q  <= '0;
      mark_q <= '0;
    end else if (clr_i) begin
      out_q  <= '0;
      mark_q <= '0;
    end else begin
      if (ret) begin
        out_q[tag_ret_i.tag]  <= 1'b0;
        mark_q[tag_ret_i.tag] <= 1'b0;
      end
      if (io_take) begin
        out_q[io_tag] <= 1'b1;
      end
      if (adm_take) begin
        out_q[adm_tag] <= 1'b1;
      end
      if (dirty_i) begin
        mark_q[dirty_tag_i] <= 1'b1;
      end
    end
  end

  // Model the three ordered segments of the path by their item counts
  // A segment gives an item only if it holds one, port 0 hands a fill on only
  // with a chunk end, and each count stays within what the segment can hold.
  localparam int unsigned CapPi = 4;
  localparam int unsigned CapBuf = 8;
  localparam int unsigned CapFill = 8;

  logic [3:0] occ_pi_q;
  logic [3:0] occ_buf_q;
  logic [3:0] occ_fill_q;

  always_comb begin
    if (pi_chunk_in_i) assume (32'(occ_pi_q) < CapPi && !clr_i);
    if (pi_chunk_out_i) assume (occ_pi_q != '0 && 32'(occ_buf_q) < CapBuf && !clr_i);
    if (buf_chunk_out_i) assume (occ_buf_q != '0 && !clr_i);
    if (buf_fill_out_i) assume (buf_chunk_out_i && 32'(occ_fill_q) < CapFill);
    if (media_fill_out_i) assume (occ_fill_q != '0 && !clr_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_pi_q   <= '0;
      occ_buf_q  <= '0;
      occ_fill_q <= '0;
    end else if (clr_i) begin
      occ_pi_q   <= '0;
      occ_buf_q  <= '0;
      occ_fill_q <= '0;
    end else begin
      occ_pi_q   <= occ_pi_q + 4'(pi_chunk_in_i) - 4'(pi_chunk_out_i);
      occ_buf_q  <= occ_buf_q + 4'(pi_chunk_out_i) - 4'(buf_chunk_out_i);
      occ_fill_q <= occ_fill_q + 4'(buf_fill_out_i) - 4'(media_fill_out_i);
    end
  end

  // Follow the items that may be old for each marked tag
  // Every item on the path when a marked tag returns may belong to its old
  // use. Later items enter behind them, so while a segment still holds old
  // items of the tag, its exit is one of them.
  logic [NumTags-1:0][3:0] old_pi_q;
  logic [NumTags-1:0][3:0] old_buf_q;
  logic [NumTags-1:0][3:0] old_fill_q;
  logic [NumTags-1:0] model_fenced;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_pi_q   <= '0;
      old_buf_q  <= '0;
      old_fill_q <= '0;
    end else if (clr_i) begin
      old_pi_q   <= '0;
      old_buf_q  <= '0;
      old_fill_q <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (ret && 32'(tag_ret_i.tag) == t && mark_q[t]) begin
          old_pi_q[t]   <= occ_pi_q - 4'(pi_chunk_out_i);
          old_buf_q[t]  <= occ_buf_q + 4'(pi_chunk_out_i) - 4'(buf_chunk_out_i);
          old_fill_q[t] <= occ_fill_q + 4'(buf_fill_out_i) - 4'(media_fill_out_i);
        end else begin
          old_pi_q[t] <= old_pi_q[t] - 4'(pi_chunk_out_i && old_pi_q[t] != '0);
          old_buf_q[t] <= old_buf_q[t] + 4'(pi_chunk_out_i && old_pi_q[t] != '0) -
              4'(buf_chunk_out_i && old_buf_q[t] != '0);
          old_fill_q[t] <= old_fill_q[t] +
              4'(buf_fill_out_i && old_buf_q[t] != '0) -
              4'(media_fill_out_i && old_fill_q[t] != '0);
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      model_fenced[t] = (old_pi_q[t] != '0) || (old_buf_q[t] != '0) || (old_fill_q[t] != '0);
    end
  end

  // Place every tag in the pool's free, offered and fence vectors
  logic [NumTags-1:0] free_all;
  logic [NumTags-1:0] offered;
  logic [NumTags-1:0] fenced;
  logic [NumTags-1:0] placed_once;

  assign free_all = {u_dut.io_free_q, u_dut.adm_free_q};
  assign fenced = {u_dut.pend_q | u_dut.batch_q, AdmTags'(0)};

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      offered[t] = (io_valid && 32'(io_tag) == t) || (adm_valid && 32'(adm_tag) == t);
      placed_once[t] = (3'(free_all[t]) + 3'(offered[t]) + 3'(fenced[t]) + 3'(out_q[t])) == 3'd1;
    end
  end

  // Count the cycles in which a kind has a tag neither held nor fenced but offers none
  logic [2:0] io_wait_q;
  logic [2:0] adm_wait_q;
  logic io_home;
  logic adm_home;

  assign io_home  = |(~out_q[NumTags-1:AdmTags] & ~fenced[NumTags-1:AdmTags]);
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

  // Count the cycles each tag stays fenced while the path is empty
  logic path_idle;
  logic [NumTags-1:0][3:0] fence_wait_q;
  logic [NumTags-1:0] fence_short;

  assign path_idle = (occ_pi_q == '0) && (occ_buf_q == '0) && (occ_fill_q == '0) && !pi_chunk_in_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_wait_q <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        fence_wait_q[t] <= (fenced[t] && path_idle && !clr_i) ? fence_wait_q[t] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      fence_short[t] = (fence_wait_q[t] <= 4'd8);
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Every tag is exactly once free, offered, in one fence step or held by a command
      tag_place : assert (&placed_once);

      // An offered tag is of its kind, held by no command and not fenced
      offer_free :
      assert ((!io_valid || (32'(io_tag) >= AdmTags && 32'(io_tag) < NumTags &&
                                          !out_q[io_tag] && !fenced[io_tag])) &&
                           (!adm_valid || (32'(adm_tag) < AdmTags && !out_q[adm_tag])));

      // A marked tag stays fenced while any item that was on the path at its return is still there
      fence_order : assert ((model_fenced & ~fenced) == '0);

      // A tag neither held nor fenced is offered after at most one idle cycle
      offer_bound : assert (io_wait_q <= 3'd1 && adm_wait_q <= 3'd1);

      // A fenced tag leaves the fence after eight cycles of an empty path
      fence_bound : assert (&fence_short);
    end
  end

  logic unused;
  assign unused = ^{fence_busy, io_next};

endmodule

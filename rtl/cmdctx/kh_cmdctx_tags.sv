// Command tag pool

module kh_cmdctx_tags
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Prefetched I/O tag
    output logic            io_valid_o,
    output logic [TagW-1:0] io_tag_o,
    input  logic            io_take_i,
    output logic            io_next_o,

    // Prefetched admin tag
    output logic            adm_valid_o,
    output logic [TagW-1:0] adm_tag_o,
    input  logic            adm_take_i,

    // Tag return from kh_cpl
    input  kh_tag_ret_t tag_ret_i,
    input  logic        tag_ret_valid_i,
    output logic        tag_ret_ready_o,

    // Cancelled Writes and the host-to-buffer path
    input  logic            dirty_i,
    input  logic [TagW-1:0] dirty_tag_i,
    input  logic            pi_idle_i,
    input  logic            buf_idle_i,
    input  logic            fill_idle_i,
    output logic            fence_busy_o
);

  // Tags below AdmTags are kept for admin entries, the rest serve I/O
  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned AdmTags = Cfg.admin_tags;
  localparam int unsigned IoTags = NumTags - AdmTags;
  localparam int unsigned IoIdxW = (IoTags > 1) ? $clog2(IoTags) : 1;
  localparam int unsigned AdmIdxW = (AdmTags > 1) ? $clog2(AdmTags) : 1;

  logic [ IoTags-1:0] io_free_q;
  logic [ IoTags-1:0] io_free_d;
  logic [AdmTags-1:0] adm_free_q;
  logic [AdmTags-1:0] adm_free_d;

  logic [ IoTags-1:0] io_gnt;
  logic [ IoIdxW-1:0] io_gnt_idx;
  logic               io_load;
  logic [AdmTags-1:0] adm_gnt;
  logic [AdmIdxW-1:0] adm_gnt_idx;
  logic               adm_load;

  logic               io_valid_q;
  logic [   TagW-1:0] io_tag_q;
  logic               adm_valid_q;
  logic [   TagW-1:0] adm_tag_q;

  logic               ret;
  logic               ret_adm;

  // Fence of tags whose cancelled Write may still have chunks in the host-to-buffer path
  logic [ IoTags-1:0] dirty_q;
  logic [ IoTags-1:0] fence_pi_q;
  logic [ IoTags-1:0] fence_buf_q;
  logic [ IoTags-1:0] fence_fill_q;
  logic [ IoTags-1:0] fence_in;
  logic [ IoTags-1:0] fenced;
  logic [ IoTags-1:0] fence_out;
  logic [ IoIdxW-1:0] ret_idx;
  logic [ IoIdxW-1:0] dirty_idx;
  logic               ret_dirty;

  // Pick free tags round robin, so a returned tag is reused late
  kh_rr_arb #(
      .N(IoTags)
  ) u_io_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (io_free_q),
      .gnt_o    (io_gnt),
      .gnt_idx_o(io_gnt_idx),
      .advance_i(io_load)
  );

  kh_rr_arb #(
      .N(AdmTags)
  ) u_adm_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (adm_free_q),
      .gnt_o    (adm_gnt),
      .gnt_idx_o(adm_gnt_idx),
      .advance_i(adm_load)
  );

  // Refill the prefetch registers
  assign io_load = (|io_free_q) && (!io_valid_q || io_take_i);
  assign adm_load = (|adm_free_q) && (!adm_valid_q || adm_take_i);

  // Accept returns at once
  assign tag_ret_ready_o = !clr_i;
  assign ret = tag_ret_valid_i && tag_ret_ready_o;
  assign ret_adm = (32'(tag_ret_i.tag) < AdmTags);

  // Send a returned tag through the fence if its cancelled Write may have left fills behind
  assign ret_idx = IoIdxW'(32'(tag_ret_i.tag) - AdmTags);
  assign dirty_idx = IoIdxW'(32'(dirty_tag_i) - AdmTags);
  assign ret_dirty = ret && !ret_adm && dirty_q[ret_idx];

  always_comb begin
    fence_in = '0;
    if (ret_dirty) fence_in[ret_idx] = 1'b1;
  end

  assign fence_out = fence_fill_q & {IoTags{fill_idle_i}};

  // Update free vectors
  always_comb begin
    io_free_d  = io_free_q | fence_out;
    adm_free_d = adm_free_q;
    if (io_load) begin
      io_free_d = io_free_d & ~io_gnt;
    end
    if (adm_load) begin
      adm_free_d = adm_free_d & ~adm_gnt;
    end
    if (ret && ret_adm) begin
      adm_free_d[AdmIdxW'(tag_ret_i.tag)] = 1'b1;
    end
    if (ret && !ret_adm && !ret_dirty) begin
      io_free_d[ret_idx] = 1'b1;
    end
  end

  // Step through kh_pi, kh_buf and the fill queue, each seen empty at or after the step before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q      <= '0;
      fence_pi_q   <= '0;
      fence_buf_q  <= '0;
      fence_fill_q <= '0;
    end else if (clr_i) begin
      dirty_q      <= '0;
      fence_pi_q   <= '0;
      fence_buf_q  <= '0;
      fence_fill_q <= '0;
    end else begin
      if (ret_dirty) dirty_q[ret_idx] <= 1'b0;
      if (dirty_i) dirty_q[dirty_idx] <= 1'b1;
      fence_pi_q   <= (fence_pi_q & {IoTags{!pi_idle_i}}) | fence_in;
      fence_buf_q  <= (fence_buf_q & {IoTags{!buf_idle_i}}) | (fence_pi_q & {IoTags{pi_idle_i}});
      fence_fill_q <= (fence_fill_q & ~fence_out) | (fence_buf_q & {IoTags{buf_idle_i}});
    end
  end

  assign fenced = fence_pi_q | fence_buf_q | fence_fill_q;
  assign fence_busy_o = |fenced;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_free_q   <= '1;
      adm_free_q  <= '1;
      io_valid_q  <= 1'b0;
      adm_valid_q <= 1'b0;
    end else if (clr_i) begin
      io_free_q   <= '1;
      adm_free_q  <= '1;
      io_valid_q  <= 1'b0;
      adm_valid_q <= 1'b0;
    end else begin
      io_free_q  <= io_free_d;
      adm_free_q <= adm_free_d;
      if (!io_valid_q || io_take_i) begin
        io_valid_q <= io_load;
      end
      if (!adm_valid_q || adm_take_i) begin
        adm_valid_q <= adm_load;
      end
    end
  end

  // Prefetched tag values
  always_ff @(posedge clk_i) begin
    if (io_load) begin
      io_tag_q <= TagW'(32'(io_gnt_idx) + AdmTags);
    end
    if (adm_load) begin
      adm_tag_q <= TagW'(adm_gnt_idx);
    end
  end

  // The SQID of a return is kh_sqarb's
  logic unused_sqid;
  assign unused_sqid = ^tag_ret_i.sqid;

  assign io_valid_o  = io_valid_q;
  assign io_tag_o    = io_tag_q;

  // An I/O tag is offered in the next cycle
  assign io_next_o   = !clr_i && (io_load || (io_valid_q && !io_take_i));
  assign adm_valid_o = adm_valid_q;
  assign adm_tag_o   = adm_tag_q;

`ifndef SYNTHESIS
  // The next-cycle flag matches the offer
  assert property (@(posedge clk_i) disable iff (!rst_ni) io_next_o |=> io_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !io_next_o |=> !io_valid_o);

  // A tag is taken only while offered
  assert property (@(posedge clk_i) disable iff (!rst_ni) io_take_i |-> io_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) adm_take_i |-> adm_valid_o);

  // A returned tag was in use
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    ret && ret_adm |-> !adm_free_q[AdmIdxW'(tag_ret_i.tag)] &&
                       !(adm_valid_q && adm_tag_q == tag_ret_i.tag));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    ret && !ret_adm |-> !io_free_q[IoIdxW'(32'(tag_ret_i.tag) - AdmTags)] &&
                        !(io_valid_q && io_tag_q == tag_ret_i.tag));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret |-> (32'(tag_ret_i.tag) < NumTags));

  // A fenced tag is neither free nor offered, and only I/O tags are marked
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fenced & io_free_q) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    io_valid_o |-> !fenced[IoIdxW'(32'(io_tag_o) - AdmTags)]);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    ret && !ret_adm |-> !fenced[ret_idx]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dirty_i |-> (32'(dirty_tag_i) >= AdmTags) && (32'(dirty_tag_i) < NumTags));

  // Prefetched tags are of their kind
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    io_valid_o |-> (32'(io_tag_o) >= AdmTags) && (32'(io_tag_o) < NumTags));
  assert property (@(posedge clk_i) disable iff (!rst_ni) adm_valid_o |-> (32'(adm_tag_o) < AdmTags));

  // Offered tag stays until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    io_valid_o && !io_take_i |=> io_valid_o && $stable(
      io_tag_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    adm_valid_o && !adm_take_i |=> adm_valid_o && $stable(
      adm_tag_o
  ));
`endif

  // --------------------------------------------------------------------------
  // Tag pool twins of the formal proof
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // An offered tag is not also in the free vector
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    io_valid_q |-> !io_free_q[IoIdxW'(32'(io_tag_q) - AdmTags)]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    adm_valid_q |-> !adm_free_q[AdmIdxW'(adm_tag_q)]);

  // A free tag is offered in the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    (|io_free_q) && !io_valid_q |=> io_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    (|adm_free_q) && !adm_valid_q |=> adm_valid_q);

  // A tag is in at most one fence step
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fence_pi_q & fence_buf_q) == '0 && (fence_pi_q & fence_fill_q) == '0 &&
    (fence_buf_q & fence_fill_q) == '0);

  // A marked return enters the fence, and each step waits for its idle input
  logic path_idle;
  assign path_idle = pi_idle_i && buf_idle_i && fill_idle_i;

  for (genvar t = 0; t < IoTags; t++) begin : g_fence_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      ret_dirty && ret_idx == IoIdxW'(t) |=> fence_pi_q[t]);
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      fence_pi_q[t] && !pi_idle_i |=> fence_pi_q[t]);
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      fence_buf_q[t] && !buf_idle_i |=> fence_buf_q[t]);
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      fence_fill_q[t] && !fill_idle_i |=> fence_fill_q[t]);

    // Leave the fence after three cycles of an idle path
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      fenced[t] && path_idle ##1 path_idle [* 2] |=> !fenced[t]);
  end
`endif

endmodule

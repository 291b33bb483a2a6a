// Walker entry types and decode

package kh_ptrwalk_defs_pkg;
  import kh_pkg::*;

  // Entry queue and fetch sizes
  localparam int unsigned QueueDepth = 64;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCntW = QueuePtrW + 1;
  localparam int unsigned GroupMax = 8;
  localparam int unsigned CntW = 4;
  localparam int unsigned RefillLevel = 4;
  localparam int unsigned NeedW = 28;
  localparam int unsigned RemW = 13;
  localparam logic [RemW-1:0] RemMax = '1;

  // List beat rows and the head queue of each walker
  localparam int unsigned Rows = 8;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned GroupRowsMax = 4;
  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneW = 2;
  localparam int unsigned HeadDepth = 2;
  localparam int unsigned HeadCntW = $clog2(HeadDepth + 1);
  localparam int unsigned InflightW = 3;

  // Entries a walker may reserve: its queue and its head queue, so that a
  // chunk of blocks of 64 bytes or more is covered before it opens
  localparam int unsigned Slots = QueueDepth + HeadDepth;
  localparam int unsigned UsedW = $clog2(Slots + 1);

  // Bytes of the held entries, each counted up to RemMax
  localparam int unsigned HeldW = RemW + UsedW + 1;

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

  // Next list page or segment, from the link entry of an arriving beat
  typedef struct packed {
    logic [PfnW-1:0]     pfn;
    logic [PageOffW-1:0] offset;
    logic [NeedW-1:0]    need;
    logic                seg_last;
  } follow_t;

  // List unit to the row store: the arriving beat's places and the next read
  typedef struct packed {
    logic [RowW-1:0]  arr_row;
    logic [Lanes-1:0] arr_hit;
    logic [Lanes-1:0] arr_link;
    logic             rd_req;
    logic [RowW-1:0]  rd_row;
    logic [LaneW-1:0] rd_lane;
    logic             rd_link;
    logic             rd_end;
    logic             sgl;
    logic             to_host;
  } row_req_t;

  // Row store to the list unit and walker of one walker
  typedef struct packed {
    logic arr_valid;
    logic fetch_err;
    logic follow;
    logic kill;
    logic rd_gnt;
    logic push;
  } row_rsp_t;

  // SGL descriptor fields
  typedef struct packed {
    logic [3:0]  dtype;
    logic [3:0]  subtype;
    logic [23:0] rsvd;
    logic [31:0] len;
    logic [63:0] addr;
  } sgl_desc_t;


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

  // Bytes of a data or bit bucket entry, saturated at the chunk counter width
  function automatic logic [RemW-1:0] held_len(ent_kind_e kind, logic [31:0] len);
    if (kind != EntData && kind != EntBucket) begin
      return '0;
    end
    return (len[31:RemW] != '0) ? RemMax : len[RemW-1:0];
  endfunction

endpackage

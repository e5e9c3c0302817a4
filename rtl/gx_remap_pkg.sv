// Remap bank internal types

package gx_remap_pkg;

  import gx_pkg::*;

  // Upper bounds of the bank's own structures
  localparam int unsigned GX_SET_W = 8;
  localparam int unsigned GX_WAY_W = 3;
  localparam int unsigned GX_MSHR_W = 5;
  localparam int unsigned GX_MISS_W = 3;
  localparam int unsigned GX_WB_W = 3;
  localparam int unsigned GX_NEAR_W = 1;

  // Migration operations and visits that may wait on a table fetch at one time
  // The same number of MSHRs is kept back from host misses, so such an
  // operation always finds one.
  function automatic int unsigned mop_limit(int unsigned mshrs);
    return (mshrs > 4) ? 2 : 1;
  endfunction

  // Operations that pass the bank pipeline
  typedef enum logic [3:0] {
    GX_ROP_READ    = 4'd0,
    GX_ROP_WRITE   = 4'd1,
    GX_ROP_INSTALL = 4'd2,
    GX_ROP_TOKEN   = 4'd3,
    GX_ROP_COMMIT  = 4'd4,
    GX_ROP_ABORT   = 4'd5,
    GX_ROP_FILL    = 4'd6,
    GX_ROP_RELOCK  = 4'd7,
    GX_ROP_VISIT   = 4'd8
  } gx_rop_kind_e;

  typedef enum logic [1:0] {
    GX_RSRC_NEW    = 2'd0,
    GX_RSRC_REPLAY = 2'd1,
    GX_RSRC_PARK   = 2'd2
  } gx_rop_source_e;

  // The table line of a fill, relock or visit travels in page[28:4]. A fill
  // that also translates the host read or write at the head of its MSHR
  // carries that request in the host fields and its whole page. A fill or
  // relock with reuse_buffer set writes its victim back through its own
  // buffer entry and holds no reservation.
  typedef struct packed {
    gx_rop_kind_e kind;
    gx_rop_source_e source;
    logic [GX_HOST_W-1:0] host;
    logic [GX_MISS_W-1:0] entry;
    logic [GX_TAG_W-1:0] tag;
    logic [GX_WDB_W-1:0] wdb_index;
    logic [GX_POOL_PAGE_W-1:0] page;
    logic [GX_LINE_W-1:0] line;
    logic [GX_SLOT_W-1:0] slot;
    gx_tier_e dst_tier;
    logic [GX_MSHR_W-1:0] mshr;
    logic error;
    logic from_buffer;
    logic [GX_NEAR_W-1:0] near_chan;
    logic [GX_WB_W-1:0] buffer;
    logic reuse_buffer;
    logic with_request;
    logic request_write;
  } gx_rop_t;

  // Fields of a waiting operation kept in the miss buffer
  typedef struct packed {
    gx_rop_kind_e kind;
    logic [GX_TAG_W-1:0] tag;
    logic [GX_WDB_W-1:0] wdb_index;
    logic [GX_POOL_PAGE_W-1:0] page;
    logic [GX_LINE_W-1:0] line;
    logic [GX_SLOT_W-1:0] slot;
    gx_tier_e dst_tier;
  } gx_miss_payload_t;

  // Line change made by the translation stage
  typedef struct packed {
    logic valid;
    logic [GX_SET_W-1:0] set;
    logic [GX_WAY_W-1:0] way;
    logic install;
    logic [GX_TLINE_W-1:0] tline;
    logic [GX_HOST_W-1:0] owner;
    logic lock;
    logic locked;
    logic entry_write;
    logic access_write;
    logic access_clear;
    logic [GX_SLOT_IN_TLINE_W-1:0] slot;
    gx_entry_t entry;
    logic dirty;
    logic pin;
    logic unpin;
    logic touch;
    gx_tline_t data;
  } gx_rchg_t;

  // Whole line and tag waiting in the write queue
  typedef struct packed {
    logic [GX_SET_W-1:0] set;
    logic [GX_WAY_W-1:0] way;
    logic [GX_TLINE_W-1:0] tline;
    logic [GX_HOST_W-1:0] owner;
    logic locked;
    gx_tline_t data;
  } gx_line_write_t;

  // Grants held back for the write queue
  typedef struct packed {
    logic waiting;
    logic no_room;
  } gx_grant_hold_t;

  // Miss buffer and MSHR updates from the translation stage
  typedef struct packed {
    logic [GX_HOST_W-1:0] host;
    logic [GX_MISS_W-1:0] entry;
    logic [GX_MSHR_W-1:0] mshr;
    logic [GX_TLINE_W-1:0] tline;
    logic release_entry;
    logic link;
    logic alloc;
    logic alloc_mop;
    logic park_append;
    logic park_pop;
    logic park_return;
    logic replay_done;
    logic fill_done;
    logic fill_request;
    logic fill_error;
    logic fill_bounce;
  } gx_miss_cmd_t;

  // What the translation stage does with an operation
  typedef enum logic [3:0] {
    GX_ACT_NONE,
    GX_ACT_EXECUTE,
    GX_ACT_ERROR,
    GX_ACT_JOIN,
    GX_ACT_ALLOC,
    GX_ACT_PARK,
    GX_ACT_STAY,
    GX_ACT_TOKEN,
    GX_ACT_INSTALL,
    GX_ACT_FILL_ERROR,
    GX_ACT_BOUNCE,
    GX_ACT_LOCK,
    GX_ACT_SKIP
  } gx_xlate_action_e;

  typedef enum logic [1:0] {
    GX_MSHR_FETCH   = 2'd0,
    GX_MSHR_READY   = 2'd1,
    GX_MSHR_FILLING = 2'd2,
    GX_MSHR_REPLAY  = 2'd3
  } gx_mshr_state_e;

  // Operation kinds that look up the table line
  function automatic logic rop_is_lookup(gx_rop_kind_e kind);
    return kind inside {GX_ROP_READ, GX_ROP_WRITE, GX_ROP_INSTALL, GX_ROP_COMMIT, GX_ROP_ABORT,
                        GX_ROP_VISIT};
  endfunction

  function automatic logic rop_is_host(gx_rop_kind_e kind);
    return kind inside {GX_ROP_READ, GX_ROP_WRITE};
  endfunction

  function automatic logic rop_is_install(gx_rop_kind_e kind);
    return kind inside {GX_ROP_FILL, GX_ROP_RELOCK};
  endfunction

  // Operation kinds that can write a whole line through the write queue
  function automatic logic rop_writes_line(gx_rop_kind_e kind);
    return kind inside {GX_ROP_INSTALL, GX_ROP_COMMIT, GX_ROP_ABORT, GX_ROP_FILL, GX_ROP_RELOCK};
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // These two read only a few fields of the change.

  // Changes that write the tag and entry RAMs through the write queue
  function automatic logic change_writes_line(gx_rchg_t change);
    return change.valid && (change.install || change.lock || change.entry_write);
  endfunction

  // Access bits that a change writes in place
  function automatic logic [GX_ENTRIES_PER_TLINE-1:0] change_access_mask(gx_rchg_t change);
    logic [GX_ENTRIES_PER_TLINE-1:0] mask;
    mask = '0;
    if (change.valid && (change.install || change.access_clear)) begin
      mask = '1;
    end else if (change.valid && change.access_write) begin
      mask[change.slot] = 1'b1;
    end
    return mask;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Table line of a pool page
  function automatic logic [GX_TLINE_W-1:0] page_tline(logic [GX_POOL_PAGE_W-1:0] page);
    return GX_TLINE_W'(page >> GX_SLOT_IN_TLINE_W);
  endfunction

  // Set of a table line, from the bits above the bank bits
  function automatic logic [GX_SET_W-1:0] tline_set(logic [GX_TLINE_W-1:0] tline,
                                                    int unsigned set_w);
    logic [GX_TLINE_W-1:0] upper;
    upper = tline >> 2;
    return GX_SET_W'(upper & ((GX_TLINE_W'(1) << set_w) - GX_TLINE_W'(1)));
  endfunction

  // Tag of a table line, right aligned
  // With four banks the two low bits follow from the bank and the set, so the
  // tag leaves them out. With one bank they are kept at the bottom of the tag.
  function automatic logic [GX_TLINE_W-1:0] tline_tag(logic [GX_TLINE_W-1:0] tline,
                                                      int unsigned set_w, int unsigned banks);
    logic [GX_TLINE_W-1:0] above;
    above = tline >> (2 + set_w);
    return (banks == 1) ? ((above << 2) | GX_TLINE_W'(tline[1:0])) : above;
  endfunction

  // Table line from its tag, set and bank
  function automatic logic [GX_TLINE_W-1:0] tline_build(
      logic [GX_TLINE_W-1:0] tag, logic [GX_SET_W-1:0] set, logic [GX_BANK_W-1:0] bank,
      int unsigned set_w, int unsigned banks);
    logic [GX_TLINE_W-1:0] upper;
    logic [1:0] low;
    if (banks == 1) begin
      upper = ((tag >> 2) << set_w) | GX_TLINE_W'(set);
      low   = tag[1:0];
    end else begin
      upper = (tag << set_w) | GX_TLINE_W'(set);
      low   = bank ^ upper[1:0] ^ upper[3:2];
    end
    return (upper << 2) | GX_TLINE_W'(low);
  endfunction

endpackage

// Groix-MTC shared definitions

package gx_pkg;

  // Address and data widths
  localparam int unsigned GX_HPA_W = 52;
  localparam int unsigned GX_LINE_OFFSET_W = 6;
  localparam int unsigned GX_PAGE_OFFSET_W = 12;
  localparam int unsigned GX_LINES_PER_PAGE = 64;
  localparam int unsigned GX_LINE_W = 6;
  localparam int unsigned GX_HLINE_W = GX_HPA_W - GX_LINE_OFFSET_W;
  localparam int unsigned GX_HPAGE_W = GX_HPA_W - GX_PAGE_OFFSET_W;
  localparam int unsigned GX_TAG_W = 8;
  localparam int unsigned GX_TAGS = 256;
  localparam int unsigned GX_DATA_W = 512;
  localparam int unsigned GX_STRB_W = GX_DATA_W / 8;

  // Pool, frames and the remap table
  localparam int unsigned GX_POOL_PAGE_W = 29;
  localparam int unsigned GX_FRAME_W = 29;
  localparam int unsigned GX_COUNT_W = GX_FRAME_W + 1;
  localparam int unsigned GX_ENTRIES_PER_TLINE = 16;
  localparam int unsigned GX_SLOT_IN_TLINE_W = 4;
  localparam int unsigned GX_TLINE_W = GX_POOL_PAGE_W - GX_SLOT_IN_TLINE_W;

  // AXI4 managers
  localparam int unsigned GX_AXI_ADDR_W = 44;
  localparam int unsigned GX_AXI_ID_W = 8;
  localparam int unsigned GX_CADDR_W = GX_AXI_ADDR_W - GX_LINE_OFFSET_W;
  localparam int unsigned GX_CPAGE_W = GX_AXI_ADDR_W - GX_PAGE_OFFSET_W;
  localparam logic [2:0] GX_AXI_SIZE_64B = 3'd6;
  localparam logic [1:0] GX_AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] GX_AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] GX_AXI_RESP_SLVERR = 2'b10;

  // Upper bounds shared by every build
  localparam int unsigned GX_MAX_HOSTS = 8;
  localparam int unsigned GX_HOST_W = 3;
  localparam int unsigned GX_MAX_EXTENTS = 8;
  localparam int unsigned GX_MAX_CHANS = 4;
  localparam int unsigned GX_CHAN_W = 2;
  localparam int unsigned GX_BANK_W = 2;
  localparam int unsigned GX_MAX_SLOTS = 16;
  localparam int unsigned GX_SLOT_W = 4;
  localparam int unsigned GX_WDB_W = 8;
  localparam int unsigned GX_EPOCHS = 4;
  localparam int unsigned GX_EPOCH_W = 2;
  localparam int unsigned GX_SOURCE_W = 12;
  localparam int unsigned GX_WEIGHT_W = 8;
  localparam int unsigned GX_RATE_BURST_W = 6;
  localparam int unsigned GX_RATE_WINDOW_W = 10;

  // Hot and cold page tracking
  localparam int unsigned GX_HIST_BINS = 16;
  localparam int unsigned GX_HIST_W = 16;
  localparam int unsigned GX_SKETCH_W = 16;
  localparam int unsigned GX_COLD_W = 4;

  // Slots of compressed far pages
  localparam int unsigned GX_COMP_SLOT_W = GX_DATA_W / 2;
  localparam int unsigned GX_COMP_CODE_W = 4;

  // Build configuration
  typedef struct packed {
    int unsigned hosts;
    int unsigned near_chans;
    int unsigned far_chans;
    int unsigned banks;
    int unsigned sets;
    int unsigned ways;
    int unsigned mshrs;
    int unsigned writebacks;
    int unsigned slots;
    int unsigned trackers;
    int unsigned table_trackers;
    int unsigned copy_trackers;
    int unsigned extents;
    int unsigned candidates;
    int unsigned ingress_depth;
    int unsigned wdb_entries;
    int unsigned rsp_entries;
    int unsigned bank_queue_depth;
    int unsigned xq_depth;
    int unsigned class_depth;
    int unsigned copy_lines_near;
    int unsigned copy_lines_far;
    int unsigned write_queue_depth;
    int unsigned stack_top;
    int unsigned dfq_top;
    int unsigned pin_entries;
    int unsigned cmd_depth;
    int unsigned fault_depth;
    int unsigned sketch_rows;
    int unsigned sketch_cols;
    int unsigned cold_candidates;
  } gx_cfg_t;

  localparam gx_cfg_t GX_CFG_LARGE = '{
      hosts: 8,
      near_chans: 2,
      far_chans: 2,
      banks: 4,
      sets: 256,
      ways: 8,
      mshrs: 32,
      writebacks: 8,
      slots: 16,
      trackers: 256,
      table_trackers: 16,
      copy_trackers: 16,
      extents: 8,
      candidates: 64,
      ingress_depth: 16,
      wdb_entries: 256,
      rsp_entries: 256,
      bank_queue_depth: 8,
      xq_depth: 14,
      class_depth: 4,
      copy_lines_near: 64,
      copy_lines_far: 128,
      write_queue_depth: 4,
      stack_top: 64,
      dfq_top: 32,
      pin_entries: 64,
      cmd_depth: 8,
      fault_depth: 32,
      sketch_rows: 4,
      sketch_cols: 1024,
      cold_candidates: 16
  };

  localparam gx_cfg_t GX_CFG_SMALL = '{
      hosts: 2,
      near_chans: 1,
      far_chans: 1,
      banks: 4,
      sets: 64,
      ways: 8,
      mshrs: 32,
      writebacks: 8,
      slots: 16,
      trackers: 256,
      table_trackers: 16,
      copy_trackers: 16,
      extents: 8,
      candidates: 64,
      ingress_depth: 16,
      wdb_entries: 256,
      rsp_entries: 256,
      bank_queue_depth: 8,
      xq_depth: 14,
      class_depth: 4,
      copy_lines_near: 64,
      copy_lines_far: 128,
      write_queue_depth: 4,
      stack_top: 64,
      dfq_top: 32,
      pin_entries: 64,
      cmd_depth: 8,
      fault_depth: 32,
      sketch_rows: 4,
      sketch_cols: 1024,
      cold_candidates: 16
  };

  // Reduced build for the layout flow: every unit and every pipeline of the
  // large build, at small depths and one channel per tier. The free stacks
  // and the deferred-free queue keep the only depths that spill to memory.
  localparam gx_cfg_t GX_CFG_LAYOUT = '{
      hosts: 2,
      near_chans: 1,
      far_chans: 1,
      banks: 4,
      sets: 16,
      ways: 4,
      mshrs: 4,
      writebacks: 2,
      slots: 4,
      trackers: 32,
      table_trackers: 4,
      copy_trackers: 4,
      extents: 2,
      candidates: 8,
      ingress_depth: 4,
      wdb_entries: 8,
      rsp_entries: 16,
      bank_queue_depth: 4,
      xq_depth: 4,
      class_depth: 2,
      copy_lines_near: 4,
      copy_lines_far: 8,
      write_queue_depth: 4,
      stack_top: 64,
      dfq_top: 32,
      pin_entries: 8,
      cmd_depth: 2,
      fault_depth: 4,
      sketch_rows: 2,
      sketch_cols: 64,
      cold_candidates: 4
  };

  // The pool size and frame counts of the proof build (8 pages, 4 near
  // frames) are register values that the proof harness constrains.
  localparam gx_cfg_t GX_CFG_FORMAL = '{
      hosts: 2,
      near_chans: 1,
      far_chans: 1,
      banks: 1,
      sets: 2,
      ways: 2,
      mshrs: 2,
      writebacks: 2,
      slots: 2,
      trackers: 8,
      table_trackers: 2,
      copy_trackers: 2,
      extents: 1,
      candidates: 2,
      ingress_depth: 2,
      wdb_entries: 2,
      rsp_entries: 4,
      bank_queue_depth: 2,
      xq_depth: 2,
      class_depth: 2,
      copy_lines_near: 2,
      copy_lines_far: 2,
      write_queue_depth: 2,
      stack_top: 4,
      dfq_top: 2,
      pin_entries: 2,
      cmd_depth: 2,
      fault_depth: 2,
      sketch_rows: 1,
      sketch_cols: 4,
      cold_candidates: 2
  };

  // Remap bank of a table line, the XOR of its low line-number bits
  function automatic logic [GX_BANK_W-1:0] gx_bank_of(logic [5:0] line_bits, int unsigned banks);
    if (banks == 1) begin
      return '0;
    end
    return line_bits[1:0] ^ line_bits[3:2] ^ line_bits[5:4];
  endfunction

  function automatic int unsigned gx_log2(int unsigned value);
    return (value > 1) ? $clog2(value) : 1;
  endfunction

  // Common encodings
  typedef enum logic {
    GX_OP_READ  = 1'b0,
    GX_OP_WRITE = 1'b1
  } gx_op_e;

  typedef enum logic [1:0] {
    GX_STATUS_OKAY       = 2'd0,
    GX_STATUS_MEM_ERROR  = 2'd1,
    GX_STATUS_ADDR_ERROR = 2'd2
  } gx_status_e;

  typedef enum logic {
    GX_TIER_NEAR = 1'b0,
    GX_TIER_FAR  = 1'b1
  } gx_tier_e;

  // Line codes of a compressed slot
  typedef enum logic [GX_COMP_CODE_W-1:0] {
    GX_COMP_CODE_ZERO         = 4'd0,
    GX_COMP_CODE_REPEAT       = 4'd1,
    GX_COMP_CODE_BASE8_DELTA1 = 4'd2,
    GX_COMP_CODE_BASE4_DELTA1 = 4'd3,
    GX_COMP_CODE_BASE8_DELTA2 = 4'd4
  } gx_comp_code_e;

  // Remap table entry
  typedef struct packed {
    logic migrating;
    logic accessed;
    gx_tier_e tier;
    logic [GX_FRAME_W-1:0] frame;
  } gx_entry_t;

  typedef gx_entry_t [GX_ENTRIES_PER_TLINE-1:0] gx_tline_t;

  // Host port
  typedef struct packed {
    gx_op_e op;
    logic [GX_TAG_W-1:0] tag;
    logic [GX_HLINE_W-1:0] line_addr;
    logic [GX_STRB_W-1:0] strb;
    logic [GX_DATA_W-1:0] data;
  } gx_host_req_t;

  typedef struct packed {
    gx_op_e op;
    logic [GX_TAG_W-1:0] tag;
    gx_status_e status;
    logic [GX_DATA_W-1:0] data;
  } gx_host_rsp_t;

  // AXI4 channels
  typedef struct packed {
    logic [GX_AXI_ID_W-1:0] id;
    logic [GX_AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } gx_axi_ax_t;

  typedef struct packed {
    logic [GX_DATA_W-1:0] data;
    logic [GX_STRB_W-1:0] strb;
    logic last;
  } gx_axi_w_t;

  typedef struct packed {
    logic [GX_AXI_ID_W-1:0] id;
    logic [1:0] resp;
  } gx_axi_b_t;

  typedef struct packed {
    logic [GX_AXI_ID_W-1:0] id;
    logic [GX_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } gx_axi_r_t;

  typedef struct packed {
    gx_axi_ax_t aw;
    logic aw_valid;
    gx_axi_w_t w;
    logic w_valid;
    logic b_ready;
    gx_axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } gx_axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    gx_axi_b_t b;
    logic b_valid;
    logic ar_ready;
    gx_axi_r_t r;
    logic r_valid;
  } gx_axi_rsp_t;

  // Ingress to decoder
  typedef struct packed {
    gx_op_e op;
    logic [GX_TAG_W-1:0] tag;
    logic [GX_HLINE_W-1:0] line_addr;
    logic [GX_WDB_W-1:0] wdb_index;
  } gx_ireq_t;

  // Decoder to bank queues
  typedef struct packed {
    gx_op_e op;
    logic [GX_TAG_W-1:0] tag;
    logic [GX_POOL_PAGE_W-1:0] page;
    logic [GX_LINE_W-1:0] line;
    logic [GX_WDB_W-1:0] wdb_index;
  } gx_dreq_t;

  // Decoder error to egress
  typedef struct packed {
    gx_op_e op;
    logic [GX_TAG_W-1:0] tag;
  } gx_derr_t;

  // Write-data buffer entry
  typedef struct packed {
    logic [GX_STRB_W-1:0] strb;
    logic [GX_DATA_W-1:0] data;
  } gx_wdata_t;

  // Translated request, appended to a channel's sub-queue
  typedef enum logic [1:0] {
    GX_XQ_READ  = 2'd0,
    GX_XQ_WRITE = 2'd1,
    GX_XQ_TOKEN = 2'd2
  } gx_xkind_e;

  typedef struct packed {
    gx_xkind_e kind;
    logic [GX_HOST_W-1:0] host;
    logic [GX_TAG_W-1:0] tag;
    logic [GX_WDB_W-1:0] wdb_index;
    logic [GX_CADDR_W-1:0] caddr;
    logic [GX_EPOCH_W-1:0] epoch;
    logic pair;
    logic dest;
    logic held;
    logic [GX_SLOT_W-1:0] slot;
    logic [GX_LINE_W-1:0] line;
  } gx_xreq_t;

  // Completion from a channel to a host egress
  typedef struct packed {
    gx_op_e op;
    logic [GX_HOST_W-1:0] host;
    logic [GX_TAG_W-1:0] tag;
    logic pair;
    gx_status_e status;
    logic [GX_DATA_W-1:0] data;
  } gx_cpl_t;

  // Class traffic (table, copy and free-list lines)
  typedef enum logic [2:0] {
    GX_CLS_TABLE_READ  = 3'd0,
    GX_CLS_TABLE_WRITE = 3'd1,
    GX_CLS_COPY_READ   = 3'd2,
    GX_CLS_COPY_WRITE  = 3'd3,
    GX_CLS_LIST_READ   = 3'd4,
    GX_CLS_LIST_WRITE  = 3'd5
  } gx_ckind_e;

  typedef enum logic [1:0] {
    GX_CRES_OKAY    = 2'd0,
    GX_CRES_ERROR   = 2'd1,
    GX_CRES_DROPPED = 2'd2
  } gx_cstatus_e;

  // Source field: unit in the top two bits, the unit's own index below
  typedef enum logic [1:0] {
    GX_SRC_WALKER  = 2'd0,
    GX_SRC_MIGRATE = 2'd1,
    GX_SRC_EPOCH   = 2'd2
  } gx_src_unit_e;

  typedef struct packed {
    gx_ckind_e kind;
    logic [GX_CADDR_W-1:0] caddr;
    gx_src_unit_e unit;
    logic [GX_SOURCE_W-3:0] source;
    logic charge_valid;
    logic [GX_HOST_W-1:0] charge_host;
    logic [GX_DATA_W-1:0] data;
  } gx_creq_t;

  typedef struct packed {
    gx_ckind_e kind;
    gx_src_unit_e unit;
    logic [GX_SOURCE_W-3:0] source;
    gx_cstatus_e status;
    logic [GX_DATA_W-1:0] data;
  } gx_cres_t;

  // Migration engine to banks
  typedef enum logic [1:0] {
    GX_MOP_INSTALL = 2'd0,
    GX_MOP_TOKEN   = 2'd1,
    GX_MOP_COMMIT  = 2'd2,
    GX_MOP_ABORT   = 2'd3
  } gx_mop_kind_e;

  typedef struct packed {
    gx_mop_kind_e kind;
    logic [GX_SLOT_W-1:0] slot;
    logic [GX_HOST_W-1:0] host;
    logic [GX_POOL_PAGE_W-1:0] page;
    logic [GX_LINE_W-1:0] line;
    gx_tier_e dst_tier;
  } gx_mop_t;

  // Bank translation stage to migration engine
  typedef enum logic [2:0] {
    GX_MEV_INSTALLED    = 3'd0,
    GX_MEV_INSTALL_FAIL = 3'd1,
    GX_MEV_TOKEN        = 3'd2,
    GX_MEV_COMMITTED    = 3'd3,
    GX_MEV_ABORTED      = 3'd4,
    GX_MEV_HELD         = 3'd5,
    GX_MEV_FETCH_ERROR  = 3'd6
  } gx_mev_kind_e;

  typedef struct packed {
    gx_mev_kind_e kind;
    logic [GX_SLOT_W-1:0] slot;
    logic [GX_LINE_W-1:0] line;
    gx_entry_t entry;
  } gx_mev_t;

  // Slot state seen by every bank and channel
  typedef struct packed {
    logic active;
    logic aborted;
    logic [GX_HOST_W-1:0] host;
    logic [GX_POOL_PAGE_W-1:0] page;
    gx_tier_e src_tier;
    logic [GX_FRAME_W-1:0] src_frame;
    gx_tier_e dst_tier;
    logic [GX_FRAME_W-1:0] dst_frame;
    logic [GX_LINES_PER_PAGE-1:0] copying;
    logic [GX_LINES_PER_PAGE-1:0] copied;
  } gx_slot_view_t;

  // Policy engine to migration engine
  typedef enum logic [1:0] {
    GX_MREQ_PROMOTE = 2'd0,
    GX_MREQ_DEMOTE  = 2'd1,
    GX_MREQ_PIN     = 2'd2
  } gx_mreq_reason_e;

  typedef struct packed {
    gx_mreq_reason_e reason;
    logic [GX_HOST_W-1:0] host;
    logic [GX_POOL_PAGE_W-1:0] page;
    gx_tier_e dst_tier;
  } gx_mreq_t;

  typedef enum logic [1:0] {
    GX_MDONE_COMMITTED = 2'd0,
    GX_MDONE_ABORTED   = 2'd1,
    GX_MDONE_IN_PLACE  = 2'd2,
    GX_MDONE_REFUSED   = 2'd3
  } gx_mdone_status_e;

  typedef struct packed {
    gx_mdone_status_e status;
    gx_mreq_reason_e reason;
    logic [GX_HOST_W-1:0] host;
    logic [GX_POOL_PAGE_W-1:0] page;
    gx_tier_e dst_tier;
  } gx_mdone_t;

  // Translation of a host request to a far frame, seen by the hot-page tracker
  typedef struct packed {
    logic [GX_HOST_W-1:0] host;
    logic [GX_POOL_PAGE_W-1:0] page;
    logic [GX_CHAN_W-1:0] far_chan;
  } gx_touch_t;

  // Candidate of the hot-page tracker
  typedef struct packed {
    logic valid;
    logic [GX_POOL_PAGE_W-1:0] page;
    logic [GX_SKETCH_W-1:0] count;
  } gx_hot_entry_t;

  // Cold scanner visit of one table line, and its result
  typedef struct packed {
    logic [GX_HOST_W-1:0]  host;
    logic [GX_TLINE_W-1:0] tline;
  } gx_scan_t;

  typedef struct packed {
    logic [GX_HOST_W-1:0] host;
    logic [GX_TLINE_W-1:0] tline;
    logic error;
    logic [GX_ENTRIES_PER_TLINE-1:0] cold;
  } gx_scan_result_t;

  // Demotion candidate handed from the cold scanner to the policy engine
  typedef struct packed {
    logic [GX_POOL_PAGE_W-1:0] page;
    logic [GX_COLD_W-1:0] cold_sweeps;
  } gx_cold_entry_t;

  // Frame pushed to the deferred-free queue or straight to a free stack
  typedef struct packed {
    gx_tier_e tier;
    logic [GX_FRAME_W-1:0] frame;
  } gx_frame_t;

  // Fault log
  typedef enum logic [3:0] {
    GX_FAULT_FIREWALL     = 4'd0,
    GX_FAULT_TAG_BUSY     = 4'd1,
    GX_FAULT_NO_CREDIT    = 4'd2,
    GX_FAULT_FLUSHING     = 4'd3,
    GX_FAULT_HOST_MEM     = 4'd4,
    GX_FAULT_TABLE_READ   = 4'd5,
    GX_FAULT_TABLE_WRITE  = 4'd6,
    GX_FAULT_COPY         = 4'd7,
    GX_FAULT_LIST         = 4'd8,
    GX_FAULT_CREDIT_STALL = 4'd9,
    GX_FAULT_TABLE_INIT   = 4'd10
  } gx_fault_code_e;

  typedef struct packed {
    gx_fault_code_e code;
    logic [GX_HOST_W-1:0] host;
    logic [GX_TAG_W-1:0] tag;
    logic [GX_AXI_ADDR_W-1:0] info;
  } gx_fault_t;

  // Software commands and their completions
  typedef enum logic [2:0] {
    GX_CMD_PIN    = 3'd1,
    GX_CMD_UNPIN  = 3'd2,
    GX_CMD_DEMOTE = 3'd3,
    GX_CMD_QUOTA  = 3'd4
  } gx_cmd_op_e;

  typedef enum logic [2:0] {
    GX_CMD_DONE          = 3'd0,
    GX_CMD_BUSY          = 3'd1,
    GX_CMD_PINNED        = 3'd2,
    GX_CMD_UNKNOWN_PAGE  = 3'd3,
    GX_CMD_PIN_FULL      = 3'd4,
    GX_CMD_BELOW_RESERVE = 3'd5,
    GX_CMD_INFEASIBLE    = 3'd6,
    GX_CMD_FAILED        = 3'd7
  } gx_cmd_status_e;

  typedef struct packed {
    gx_cmd_op_e op;
    logic [7:0] id;
    logic [GX_HOST_W-1:0] host;
    logic [GX_POOL_PAGE_W-1:0] page;
    gx_tier_e tier;
    logic [GX_COUNT_W-1:0] reserve;
    logic [GX_COUNT_W-1:0] cap;
    logic [15:0] budget;
  } gx_cmd_t;

  typedef struct packed {
    gx_cmd_op_e op;
    logic [7:0] id;
    gx_cmd_status_e status;
  } gx_cmd_cpl_t;

  // Registers seen by the units
  typedef struct packed {
    logic [GX_HPAGE_W-1:0] base_page;
    logic [GX_POOL_PAGE_W:0] page_count;
    logic [GX_POOL_PAGE_W-1:0] pool_page;
  } gx_extent_t;

  typedef struct packed {
    gx_extent_t [GX_MAX_EXTENTS-1:0] extent;
    logic [GX_POOL_PAGE_W-1:0] pool_base;
    logic [GX_POOL_PAGE_W:0] pool_pages;
    logic [GX_WEIGHT_W-1:0] weight;
    logic [8:0] tracker_min;
    logic [8:0] tracker_max;
    logic [15:0] line_quota;
    logic [5:0] mshr_quota;
    logic [4:0] slot_limit;
  } gx_host_cfg_t;

  typedef struct packed {
    gx_host_cfg_t [GX_MAX_HOSTS-1:0] host;
    logic enable;
    logic [GX_CPAGE_W-1:0] table_base;
    logic [GX_CPAGE_W-1:0] near_base;
    logic [GX_CPAGE_W-1:0] far_base;
    logic [GX_CPAGE_W-1:0] near_stack_base;
    logic [GX_CPAGE_W-1:0] far_stack_base;
    logic [GX_CPAGE_W-1:0] dfq_base;
    logic [GX_POOL_PAGE_W:0] pool_pages;
    logic [GX_COUNT_W-1:0] near_frames;
    logic [GX_COUNT_W-1:0] far_frames;
    logic [12:0] class_share;
    logic [4:0] epoch_period_log2;
    logic [31:0] credit_timeout;
    logic [15:0] scan_interval;
    logic [3:0] sample_log2;
    logic promote_enable;
    logic swap_enable;
    logic [GX_RATE_BURST_W-1:0] rate_burst;
    logic [GX_RATE_WINDOW_W-1:0] rate_window;
  } gx_regs_t;

endpackage

// Control register map

package gx_csr_pkg;
  import gx_pkg::*;

  localparam int unsigned DATA_W = 32;
  localparam int unsigned WORD_W = 6;
  localparam int unsigned EXTENT_W = 3;

  // Global register words (byte offset / 4)
  localparam logic [WORD_W-1:0] WORD_BUILD = 6'h00;
  localparam logic [WORD_W-1:0] WORD_CTRL = 6'h01;
  localparam logic [WORD_W-1:0] WORD_STATUS = 6'h02;
  localparam logic [WORD_W-1:0] WORD_INT_STATUS = 6'h03;
  localparam logic [WORD_W-1:0] WORD_INT_MASK = 6'h04;
  localparam logic [WORD_W-1:0] WORD_EPOCH = 6'h05;
  localparam logic [WORD_W-1:0] WORD_FREE_NEAR = 6'h06;
  localparam logic [WORD_W-1:0] WORD_FREE_FAR = 6'h07;
  localparam logic [WORD_W-1:0] WORD_DFQ_COUNT = 6'h08;
  localparam logic [WORD_W-1:0] WORD_TABLE_BASE = 6'h10;
  localparam logic [WORD_W-1:0] WORD_NEAR_BASE = 6'h11;
  localparam logic [WORD_W-1:0] WORD_FAR_BASE = 6'h12;
  localparam logic [WORD_W-1:0] WORD_NEAR_STACK_BASE = 6'h13;
  localparam logic [WORD_W-1:0] WORD_FAR_STACK_BASE = 6'h14;
  localparam logic [WORD_W-1:0] WORD_DFQ_BASE = 6'h15;
  localparam logic [WORD_W-1:0] WORD_POOL_PAGES = 6'h16;
  localparam logic [WORD_W-1:0] WORD_NEAR_FRAMES = 6'h17;
  localparam logic [WORD_W-1:0] WORD_FAR_FRAMES = 6'h18;
  localparam logic [WORD_W-1:0] WORD_CLASS_SHARE = 6'h19;
  localparam logic [WORD_W-1:0] WORD_EPOCH_PERIOD_LOG2 = 6'h1A;
  localparam logic [WORD_W-1:0] WORD_CREDIT_TIMEOUT = 6'h1B;
  localparam logic [WORD_W-1:0] WORD_SCAN_INTERVAL = 6'h1C;
  localparam logic [WORD_W-1:0] WORD_SAMPLE_LOG2 = 6'h1D;
  localparam logic [WORD_W-1:0] WORD_POLICY_CTRL = 6'h1E;
  localparam logic [WORD_W-1:0] WORD_RATE_BURST = 6'h1F;
  localparam logic [WORD_W-1:0] WORD_CMD_PAGE = 6'h20;
  localparam logic [WORD_W-1:0] WORD_CMD_TARGET = 6'h21;
  localparam logic [WORD_W-1:0] WORD_CMD_RESERVE = 6'h22;
  localparam logic [WORD_W-1:0] WORD_CMD_CAP = 6'h23;
  localparam logic [WORD_W-1:0] WORD_CMD_BUDGET = 6'h24;
  localparam logic [WORD_W-1:0] WORD_CMD = 6'h25;
  localparam logic [WORD_W-1:0] WORD_QUEUE_STATUS = 6'h26;
  localparam logic [WORD_W-1:0] WORD_CPL = 6'h27;
  localparam logic [WORD_W-1:0] WORD_FAULT = 6'h28;
  localparam logic [WORD_W-1:0] WORD_FAULT_INFO_LO = 6'h29;
  localparam logic [WORD_W-1:0] WORD_FAULT_INFO_HI = 6'h2A;
  localparam logic [WORD_W-1:0] WORD_FAULT_LOST = 6'h2B;
  localparam logic [WORD_W-1:0] WORD_SAMPLE_DROPS = 6'h2C;
  localparam logic [WORD_W-1:0] WORD_RATE_WINDOW = 6'h2E;

  // Per-host configuration words
  localparam logic [WORD_W-1:0] WORD_HOST_POOL_BASE = 6'h00;
  localparam logic [WORD_W-1:0] WORD_HOST_POOL_PAGES = 6'h01;
  localparam logic [WORD_W-1:0] WORD_HOST_WEIGHT = 6'h02;
  localparam logic [WORD_W-1:0] WORD_HOST_TRACKER_MIN = 6'h03;
  localparam logic [WORD_W-1:0] WORD_HOST_TRACKER_MAX = 6'h04;
  localparam logic [WORD_W-1:0] WORD_HOST_LINE_QUOTA = 6'h05;
  localparam logic [WORD_W-1:0] WORD_HOST_MSHR_QUOTA = 6'h06;
  localparam logic [WORD_W-1:0] WORD_HOST_SLOT_LIMIT = 6'h07;
  localparam logic [WORD_W-1:0] WORD_EXT_FIRST = 6'h10;

  // Extent registers, word within the extent
  localparam logic [1:0] EXT_BASE_PAGE_LO = 2'd0;
  localparam logic [1:0] EXT_BASE_PAGE_HI = 2'd1;
  localparam logic [1:0] EXT_PAGE_COUNT = 2'd2;
  localparam logic [1:0] EXT_POOL_PAGE = 2'd3;

  // Per-host status words
  localparam logic [1:0] STATUS_NEAR_OCCUPANCY = 2'd0;
  localparam logic [1:0] STATUS_RESERVATION = 2'd1;
  localparam logic [1:0] STATUS_CAP = 2'd2;
  localparam logic [1:0] STATUS_BUDGET_LEFT = 2'd3;

  typedef enum logic [2:0] {
    REGION_NONE,
    REGION_GLOBAL,
    REGION_HOST_STATUS,
    REGION_HOST_CONFIG,
    REGION_HOST_POLICY,
    REGION_HIST
  } region_e;

  typedef struct packed {
    region_e region;
    logic [GX_HOST_W-1:0] host;
    logic [EXTENT_W-1:0] extent;
    logic [WORD_W-1:0] word;
  } decode_t;

  // Decode a word address
  // The histogram window puts host h at 0x0400 + 0x40 h, so its host comes
  // from address[8:6] and its bin from address[5:2], the low bits of word.
  function automatic decode_t decode_address(logic [15:2] address, int unsigned hosts,
                                             int unsigned extents);
    decode_t result;
    logic extent_range;
    result = '0;
    result.word = address[7:2];
    extent_range = (address[7:6] == 2'b01) || (address[7:6] == 2'b10);
    if (address[15:8] == 8'h00) begin
      case (address[7:2])
        WORD_BUILD, WORD_CTRL, WORD_STATUS, WORD_INT_STATUS, WORD_INT_MASK, WORD_EPOCH,
        WORD_FREE_NEAR, WORD_FREE_FAR, WORD_DFQ_COUNT, WORD_TABLE_BASE, WORD_NEAR_BASE,
        WORD_FAR_BASE, WORD_NEAR_STACK_BASE, WORD_FAR_STACK_BASE, WORD_DFQ_BASE,
        WORD_POOL_PAGES, WORD_NEAR_FRAMES, WORD_FAR_FRAMES, WORD_CLASS_SHARE,
        WORD_EPOCH_PERIOD_LOG2, WORD_CREDIT_TIMEOUT, WORD_SCAN_INTERVAL, WORD_SAMPLE_LOG2,
        WORD_POLICY_CTRL, WORD_CMD_PAGE, WORD_CMD_TARGET, WORD_CMD_RESERVE, WORD_CMD_CAP,
        WORD_CMD_BUDGET, WORD_CMD, WORD_QUEUE_STATUS, WORD_CPL, WORD_FAULT, WORD_FAULT_INFO_LO,
        WORD_FAULT_INFO_HI, WORD_FAULT_LOST, WORD_SAMPLE_DROPS, WORD_RATE_BURST, WORD_RATE_WINDOW: begin
          result.region = REGION_GLOBAL;
        end
        default: begin
          result.region = REGION_NONE;
        end
      endcase
    end else if (address[15:8] == 8'h02 && !address[7]) begin
      result.host = address[6:4];
      if (32'(address[6:4]) < hosts) begin
        result.region = REGION_HOST_STATUS;
      end
    end else if (address[15:8] == 8'h03 && !address[7] && address[3:2] == 2'b00) begin
      result.host = address[6:4];
      if (32'(address[6:4]) < hosts) begin
        result.region = REGION_HOST_POLICY;
      end
    end else if (address[15:9] == 7'b0000010) begin
      result.host = address[8:6];
      if (32'(address[8:6]) < hosts) begin
        result.region = REGION_HIST;
      end
    end else if (address[15:11] == 5'b00010) begin
      // Extent k sits at words 0x10 + 4k, so k is {address[7], address[5:4]}
      result.host   = address[10:8];
      result.extent = {address[7], address[5:4]};
      if (32'(address[10:8]) < hosts) begin
        if (address[7:2] <= WORD_HOST_SLOT_LIMIT) begin
          result.region = REGION_HOST_CONFIG;
        end else if (extent_range && 32'(result.extent) < extents) begin
          result.region = REGION_HOST_CONFIG;
        end
      end
    end
    return result;
  endfunction

  // Merge the enabled byte lanes of a write
  function automatic logic [DATA_W-1:0] merge_lanes(
      logic [DATA_W-1:0] old_value, logic [DATA_W-1:0] write_value, logic [3:0] strobe);
    logic [DATA_W-1:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? write_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

endpackage

// Register layer

package gx_tb_regs_pkg;
  import gx_pkg::GX_HIST_BINS;
  import gx_tb_pkg::TB_HOSTS;

  typedef logic [15:0] reg_addr_t;

  // Global registers
  localparam reg_addr_t BUILD = 16'h0000;
  localparam reg_addr_t CTRL = 16'h0004;
  localparam reg_addr_t STATUS = 16'h0008;
  localparam reg_addr_t INT_STATUS = 16'h000C;
  localparam reg_addr_t INT_MASK = 16'h0010;
  localparam reg_addr_t EPOCH = 16'h0014;
  localparam reg_addr_t FREE_NEAR = 16'h0018;
  localparam reg_addr_t FREE_FAR = 16'h001C;
  localparam reg_addr_t DFQ_COUNT = 16'h0020;
  localparam reg_addr_t TABLE_BASE = 16'h0040;
  localparam reg_addr_t NEAR_BASE = 16'h0044;
  localparam reg_addr_t FAR_BASE = 16'h0048;
  localparam reg_addr_t NEAR_STACK_BASE = 16'h004C;
  localparam reg_addr_t FAR_STACK_BASE = 16'h0050;
  localparam reg_addr_t DFQ_BASE = 16'h0054;
  localparam reg_addr_t POOL_PAGES = 16'h0058;
  localparam reg_addr_t NEAR_FRAMES = 16'h005C;
  localparam reg_addr_t FAR_FRAMES = 16'h0060;
  localparam reg_addr_t CLASS_SHARE = 16'h0064;
  localparam reg_addr_t EPOCH_PERIOD_LOG2 = 16'h0068;
  localparam reg_addr_t CREDIT_TIMEOUT = 16'h006C;
  localparam reg_addr_t SCAN_INTERVAL = 16'h0070;
  localparam reg_addr_t SAMPLE_LOG2 = 16'h0074;
  localparam reg_addr_t POLICY_CTRL = 16'h0078;
  localparam reg_addr_t RATE_BURST = 16'h007C;
  localparam reg_addr_t CMD_PAGE = 16'h0080;
  localparam reg_addr_t CMD_TARGET = 16'h0084;
  localparam reg_addr_t CMD_RESERVE = 16'h0088;
  localparam reg_addr_t CMD_CAP = 16'h008C;
  localparam reg_addr_t CMD_BUDGET = 16'h0090;
  localparam reg_addr_t CMD = 16'h0094;
  localparam reg_addr_t QUEUE_STATUS = 16'h0098;
  localparam reg_addr_t CPL = 16'h009C;
  localparam reg_addr_t FAULT = 16'h00A0;
  localparam reg_addr_t FAULT_INFO_LO = 16'h00A4;
  localparam reg_addr_t FAULT_INFO_HI = 16'h00A8;
  localparam reg_addr_t FAULT_LOST = 16'h00AC;
  localparam reg_addr_t SAMPLE_DROPS = 16'h00B0;
  localparam reg_addr_t RATE_WINDOW = 16'h00B8;

  // Per-host status, host h at 0x0200 + 0x10 * h
  localparam reg_addr_t HOST_STATUS_BASE = 16'h0200;
  localparam reg_addr_t HOST_STATUS_STRIDE = 16'h0010;
  localparam reg_addr_t HOST_NEAR_OCCUPANCY = 16'h0;
  localparam reg_addr_t HOST_RESERVATION = 16'h4;
  localparam reg_addr_t HOST_CAP = 16'h8;
  localparam reg_addr_t HOST_BUDGET_LEFT = 16'hC;

  // Per-host policy, host h at 0x0300 + 0x10 * h
  localparam reg_addr_t HOST_POLICY_BASE = 16'h0300;
  localparam reg_addr_t HOST_POLICY_STRIDE = 16'h0010;
  localparam reg_addr_t HOST_THRESHOLD = 16'h0;

  // Histogram of the finished epoch, host h bin b at 0x0400 + 0x40 * h + 0x4 * b
  localparam reg_addr_t HIST_BASE = 16'h0400;
  localparam reg_addr_t HIST_HOST_STRIDE = 16'h0040;
  localparam reg_addr_t HIST_BIN_STRIDE = 16'h0004;

  // Per-host configuration, host h at 0x1000 + 0x100 * h
  localparam reg_addr_t HOST_CONFIG_BASE = 16'h1000;
  localparam reg_addr_t HOST_CONFIG_STRIDE = 16'h0100;
  localparam reg_addr_t HOST_POOL_BASE = 16'h00;
  localparam reg_addr_t HOST_POOL_PAGES = 16'h04;
  localparam reg_addr_t HOST_WEIGHT = 16'h08;
  localparam reg_addr_t HOST_TRACKER_MIN = 16'h0C;
  localparam reg_addr_t HOST_TRACKER_MAX = 16'h10;
  localparam reg_addr_t HOST_LINE_QUOTA = 16'h14;
  localparam reg_addr_t HOST_MSHR_QUOTA = 16'h18;
  localparam reg_addr_t HOST_SLOT_LIMIT = 16'h1C;
  localparam reg_addr_t EXT_BASE = 16'h40;
  localparam reg_addr_t EXT_STRIDE = 16'h10;
  localparam reg_addr_t EXT_BASE_PAGE_LO = 16'h0;
  localparam reg_addr_t EXT_BASE_PAGE_HI = 16'h4;
  localparam reg_addr_t EXT_PAGE_COUNT = 16'h8;
  localparam reg_addr_t EXT_POOL_PAGE = 16'hC;

  // Fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_TABLE_INIT = 1;
  localparam int unsigned STATUS_INIT_BUSY = 0;
  localparam int unsigned STATUS_INIT_DONE = 1;
  localparam int unsigned STATUS_INIT_REFUSED = 2;
  localparam int unsigned STATUS_FATAL = 3;
  localparam int unsigned INT_FAULT = 0;
  localparam int unsigned INT_CPL = 1;
  localparam int unsigned INT_FATAL = 2;
  localparam int unsigned INT_CREDIT_STALL = 3;
  localparam int unsigned INT_INIT_DONE = 4;
  localparam int unsigned CMD_TARGET_TIER = 8;
  localparam int unsigned CMD_ID_SHIFT = 8;
  localparam int unsigned QUEUE_CMD_OVERFLOW = 31;
  localparam int unsigned POLICY_PROMOTE = 0;
  localparam int unsigned POLICY_SWAP = 1;
  localparam logic [31:0] THRESHOLD_NONE = 32'h10;
  localparam int unsigned VALID_BIT = 31;

  localparam logic [31:0] BUILD_LARGE = 32'h0000_0228;
  localparam logic [31:0] BUILD_SMALL = 32'h0000_0112;

  function automatic reg_addr_t host_threshold(int unsigned host);
    return HOST_POLICY_BASE + reg_addr_t'(host) * HOST_POLICY_STRIDE + HOST_THRESHOLD;
  endfunction

  function automatic reg_addr_t hist_reg(int unsigned host, int unsigned bin);
    return HIST_BASE + reg_addr_t'(host) * HIST_HOST_STRIDE + reg_addr_t'(bin) * HIST_BIN_STRIDE;
  endfunction

  // Register values after reset, and what each register keeps on a write
  typedef struct {
    reg_addr_t addr;
    string name;
    logic [31:0] reset_value;
    logic [31:0] write_mask;
  } reg_info_t;

  // Global registers with reset checks, then the histogram of every host of the build. Writes
  // leave read-only and read-count registers alone, so their write mask is empty. HOST_THRESHOLD
  // is not listed, because it does not reset to 0.
  localparam int unsigned GLOBAL_CONFIG_REGS = 19;
  localparam int unsigned CONFIG_REGS = GLOBAL_CONFIG_REGS + TB_HOSTS * GX_HIST_BINS;

  function automatic reg_info_t hist_info(int unsigned index);
    reg_info_t   info = '{16'h0, "", 32'h0, 32'h0};
    int unsigned host = (index - GLOBAL_CONFIG_REGS) / GX_HIST_BINS;
    int unsigned bin = (index - GLOBAL_CONFIG_REGS) % GX_HIST_BINS;
    if (index < GLOBAL_CONFIG_REGS || index >= CONFIG_REGS) return info;
    info.addr = hist_reg(host, bin);
    info.name = $sformatf("HIST[%0d][%0d]", host, bin);
    return info;
  endfunction

  function automatic reg_info_t config_reg(int unsigned index);
    case (index)
      0: return '{CTRL, "CTRL", 32'h0, 32'h1};
      1: return '{INT_MASK, "INT_MASK", 32'h0, 32'h1F};
      2: return '{TABLE_BASE, "TABLE_BASE", 32'h0, 32'hFFFF_FFFF};
      3: return '{NEAR_BASE, "NEAR_BASE", 32'h0, 32'hFFFF_FFFF};
      4: return '{FAR_BASE, "FAR_BASE", 32'h0, 32'hFFFF_FFFF};
      5: return '{NEAR_STACK_BASE, "NEAR_STACK_BASE", 32'h0, 32'hFFFF_FFFF};
      6: return '{FAR_STACK_BASE, "FAR_STACK_BASE", 32'h0, 32'hFFFF_FFFF};
      7: return '{DFQ_BASE, "DFQ_BASE", 32'h0, 32'hFFFF_FFFF};
      8: return '{POOL_PAGES, "POOL_PAGES", 32'h0, 32'h3FFF_FFFF};
      9: return '{NEAR_FRAMES, "NEAR_FRAMES", 32'h0, 32'h3FFF_FFFF};
      10: return '{FAR_FRAMES, "FAR_FRAMES", 32'h0, 32'h3FFF_FFFF};
      11: return '{CLASS_SHARE, "CLASS_SHARE", 32'h200, 32'h1FFF};
      12: return '{CREDIT_TIMEOUT, "CREDIT_TIMEOUT", 32'h0, 32'hFFFF_FFFF};
      13: return '{SCAN_INTERVAL, "SCAN_INTERVAL", 32'h0, 32'hFFFF};
      14: return '{SAMPLE_LOG2, "SAMPLE_LOG2", 32'h0, 32'hF};
      15: return '{POLICY_CTRL, "POLICY_CTRL", 32'h0, 32'h3};
      16: return '{SAMPLE_DROPS, "SAMPLE_DROPS", 32'h0, 32'h0};
      17: return '{RATE_BURST, "RATE_BURST", 32'h10, 32'h3F};
      18: return '{RATE_WINDOW, "RATE_WINDOW", 32'h40, 32'h3FF};
      default: return hist_info(index);
    endcase
  endfunction

  localparam int unsigned HOST_REGS = 8;
  function automatic reg_info_t host_reg(int unsigned index);
    case (index)
      0: return '{HOST_POOL_BASE, "HOST_POOL_BASE", 32'h0, 32'h1FFF_FFF0};
      1: return '{HOST_POOL_PAGES, "HOST_POOL_PAGES", 32'h0, 32'h3FFF_FFFF};
      2: return '{HOST_WEIGHT, "HOST_WEIGHT", 32'h1, 32'hFF};
      3: return '{HOST_TRACKER_MIN, "HOST_TRACKER_MIN", 32'h0, 32'h1FF};
      4: return '{HOST_TRACKER_MAX, "HOST_TRACKER_MAX", 32'h0, 32'h1FF};
      5: return '{HOST_LINE_QUOTA, "HOST_LINE_QUOTA", 32'h0, 32'hFFFF};
      6: return '{HOST_MSHR_QUOTA, "HOST_MSHR_QUOTA", 32'h0, 32'h3F};
      7: return '{HOST_SLOT_LIMIT, "HOST_SLOT_LIMIT", 32'h0, 32'h1F};
      default: return '{16'h0, "", 32'h0, 32'h0};
    endcase
  endfunction

  localparam int unsigned EXTENT_REGS = 4;
  function automatic reg_info_t extent_reg_info(int unsigned index);
    case (index)
      0: return '{EXT_BASE_PAGE_LO, "EXT_BASE_PAGE_LO", 32'h0, 32'hFFFF_FFFF};
      1: return '{EXT_BASE_PAGE_HI, "EXT_BASE_PAGE_HI", 32'h0, 32'hFF};
      2: return '{EXT_PAGE_COUNT, "EXT_PAGE_COUNT", 32'h0, 32'h3FFF_FFFF};
      3: return '{EXT_POOL_PAGE, "EXT_POOL_PAGE", 32'h0, 32'h1FFF_FFFF};
      default: return '{16'h0, "", 32'h0, 32'h0};
    endcase
  endfunction

  function automatic reg_addr_t host_config(int unsigned host, reg_addr_t offset);
    return HOST_CONFIG_BASE + reg_addr_t'(host) * HOST_CONFIG_STRIDE + offset;
  endfunction

  function automatic reg_addr_t host_status(int unsigned host, reg_addr_t offset);
    return HOST_STATUS_BASE + reg_addr_t'(host) * HOST_STATUS_STRIDE + offset;
  endfunction

  function automatic reg_addr_t extent_reg(int unsigned host, int unsigned index,
                                           reg_addr_t offset);
    return host_config(host, EXT_BASE + reg_addr_t'(index) * EXT_STRIDE + offset);
  endfunction

  // Command opcodes and completion codes
  typedef enum logic [2:0] {
    OP_PIN    = 3'd1,
    OP_UNPIN  = 3'd2,
    OP_DEMOTE = 3'd3,
    OP_QUOTA  = 3'd4
  } cmd_op_e;

  typedef enum logic [2:0] {
    CPL_DONE          = 3'd0,
    CPL_BUSY          = 3'd1,
    CPL_PINNED        = 3'd2,
    CPL_UNKNOWN_PAGE  = 3'd3,
    CPL_PIN_FULL      = 3'd4,
    CPL_BELOW_RESERVE = 3'd5,
    CPL_INFEASIBLE    = 3'd6,
    CPL_FAILED        = 3'd7
  } cpl_status_e;

  typedef struct packed {
    logic valid;
    logic [14:0] reserved_high;
    logic [7:0] id;
    logic reserved_low;
    cpl_status_e status;
    logic reserved_op;
    cmd_op_e op;
  } cpl_t;

  // Fault codes
  typedef enum logic [3:0] {
    FAULT_FIREWALL     = 4'd0,
    FAULT_TAG_BUSY     = 4'd1,
    FAULT_NO_CREDIT    = 4'd2,
    FAULT_FLUSHING     = 4'd3,
    FAULT_HOST_MEM     = 4'd4,
    FAULT_TABLE_READ   = 4'd5,
    FAULT_TABLE_WRITE  = 4'd6,
    FAULT_COPY         = 4'd7,
    FAULT_LIST         = 4'd8,
    FAULT_CREDIT_STALL = 4'd9,
    FAULT_TABLE_INIT   = 4'd10
  } fault_code_e;

  typedef struct {
    fault_code_e code;
    int unsigned host;
    int unsigned tag;
    logic [43:0] info;
  } fault_t;

  function automatic string fault_text(fault_t fault);
    return $sformatf("%s host %0d tag %0d info %h", fault.code.name(), fault.host, fault.tag,
                     fault.info);
  endfunction

endpackage

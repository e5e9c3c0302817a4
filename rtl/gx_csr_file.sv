// Configuration register file

module gx_csr_file
  import gx_pkg::*;
  import gx_csr_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // Read in the setup phase, 0 for a word held elsewhere
    input  decode_t              read_decode,
    output logic    [DATA_W-1:0] read_data,

    // Write at the end of an access phase
    input logic write_valid,
    input decode_t write_decode,
    input logic [DATA_W-1:0] write_data,
    input logic [3:0] write_strobe,

    // Settings
    output gx_regs_t regs,
    output gx_cmd_t  arguments
);

  // Field values
  localparam logic [4:0] EPOCH_LOG2_MIN = 5'd12;
  localparam logic [4:0] EPOCH_LOG2_MAX = 5'd26;
  localparam logic [4:0] EPOCH_LOG2_RESET = 5'd22;
  localparam logic [12:0] CLASS_SHARE_RESET = 13'd512;
  localparam logic [GX_WEIGHT_W-1:0] WEIGHT_RESET = GX_WEIGHT_W'(1);
  localparam logic [GX_RATE_BURST_W-1:0] RATE_BURST_RESET = GX_RATE_BURST_W'(16);
  localparam logic [GX_RATE_WINDOW_W-1:0] RATE_WINDOW_RESET = GX_RATE_WINDOW_W'(64);

  function automatic gx_regs_t regs_reset_value();
    gx_regs_t value;
    value = '0;
    value.class_share = CLASS_SHARE_RESET;
    value.epoch_period_log2 = EPOCH_LOG2_RESET;
    value.rate_burst = RATE_BURST_RESET;
    value.rate_window = RATE_WINDOW_RESET;
    for (int host = 0; host < CFG.hosts; host++) begin
      value.host[host].weight = WEIGHT_RESET;
    end
    return value;
  endfunction

  localparam gx_regs_t REGS_RESET = regs_reset_value();

  // Keep the epoch period in its range
  function automatic logic [4:0] clamp_epoch_log2(logic [4:0] value);
    if (value < EPOCH_LOG2_MIN) begin
      return EPOCH_LOG2_MIN;
    end else if (value > EPOCH_LOG2_MAX) begin
      return EPOCH_LOG2_MAX;
    end
    return value;
  endfunction

  gx_regs_t regs_next;
  logic global_write;
  logic host_write;

  assign global_write = write_valid && write_decode.region == REGION_GLOBAL;
  assign host_write   = write_valid && write_decode.region == REGION_HOST_CONFIG;

  // Read
  always_comb begin
    gx_host_cfg_t host_config;
    gx_extent_t   extent;
    read_data = '0;
    host_config = regs.host[read_decode.host];
    extent = host_config.extent[read_decode.extent];
    case (read_decode.region)
      REGION_GLOBAL: begin
        case (read_decode.word)
          WORD_CTRL: read_data = DATA_W'(regs.enable);
          WORD_TABLE_BASE: read_data = regs.table_base;
          WORD_NEAR_BASE: read_data = regs.near_base;
          WORD_FAR_BASE: read_data = regs.far_base;
          WORD_NEAR_STACK_BASE: read_data = regs.near_stack_base;
          WORD_FAR_STACK_BASE: read_data = regs.far_stack_base;
          WORD_DFQ_BASE: read_data = regs.dfq_base;
          WORD_POOL_PAGES: read_data = DATA_W'(regs.pool_pages);
          WORD_NEAR_FRAMES: read_data = DATA_W'(regs.near_frames);
          WORD_FAR_FRAMES: read_data = DATA_W'(regs.far_frames);
          WORD_CLASS_SHARE: read_data = DATA_W'(regs.class_share);
          WORD_EPOCH_PERIOD_LOG2: read_data = DATA_W'(regs.epoch_period_log2);
          WORD_CREDIT_TIMEOUT: read_data = regs.credit_timeout;
          WORD_SCAN_INTERVAL: read_data = DATA_W'(regs.scan_interval);
          WORD_SAMPLE_LOG2: read_data = DATA_W'(regs.sample_log2);
          WORD_POLICY_CTRL: read_data = DATA_W'({regs.swap_enable, regs.promote_enable});
          WORD_RATE_BURST: read_data = DATA_W'(regs.rate_burst);
          WORD_RATE_WINDOW: read_data = DATA_W'(regs.rate_window);
          WORD_CMD_PAGE: read_data = DATA_W'(arguments.page);
          WORD_CMD_TARGET: read_data = DATA_W'({arguments.tier, 5'd0, arguments.host});
          WORD_CMD_RESERVE: read_data = DATA_W'(arguments.reserve);
          WORD_CMD_CAP: read_data = DATA_W'(arguments.cap);
          WORD_CMD_BUDGET: read_data = DATA_W'(arguments.budget);
          default: read_data = '0;
        endcase
      end
      REGION_HOST_CONFIG: begin
        if (read_decode.word >= WORD_EXT_FIRST) begin
          case (read_decode.word[1:0])
            EXT_BASE_PAGE_LO: read_data = extent.base_page[31:0];
            EXT_BASE_PAGE_HI: read_data = DATA_W'(extent.base_page[GX_HPAGE_W-1:32]);
            EXT_PAGE_COUNT: read_data = DATA_W'(extent.page_count);
            EXT_POOL_PAGE: read_data = DATA_W'(extent.pool_page);
            default: read_data = '0;
          endcase
        end else begin
          case (read_decode.word)
            WORD_HOST_POOL_BASE: read_data = DATA_W'(host_config.pool_base);
            WORD_HOST_POOL_PAGES: read_data = DATA_W'(host_config.pool_pages);
            WORD_HOST_WEIGHT: read_data = DATA_W'(host_config.weight);
            WORD_HOST_TRACKER_MIN: read_data = DATA_W'(host_config.tracker_min);
            WORD_HOST_TRACKER_MAX: read_data = DATA_W'(host_config.tracker_max);
            WORD_HOST_LINE_QUOTA: read_data = DATA_W'(host_config.line_quota);
            WORD_HOST_MSHR_QUOTA: read_data = DATA_W'(host_config.mshr_quota);
            WORD_HOST_SLOT_LIMIT: read_data = DATA_W'(host_config.slot_limit);
            default: read_data = '0;
          endcase
        end
      end
      default: read_data = '0;
    endcase
  end

  // Write the configuration
  always_comb begin
    gx_host_cfg_t host_config;
    gx_extent_t   extent;
    regs_next = regs;
    host_config = regs.host[write_decode.host];
    extent = host_config.extent[write_decode.extent];

    if (global_write) begin
      case (write_decode.word)
        WORD_CTRL: begin
          if (write_strobe[0]) begin
            regs_next.enable = write_data[0];
          end
        end
        WORD_TABLE_BASE: begin
          regs_next.table_base = merge_lanes(regs.table_base, write_data, write_strobe);
        end
        WORD_NEAR_BASE: begin
          regs_next.near_base = merge_lanes(regs.near_base, write_data, write_strobe);
        end
        WORD_FAR_BASE: begin
          regs_next.far_base = merge_lanes(regs.far_base, write_data, write_strobe);
        end
        WORD_NEAR_STACK_BASE: begin
          regs_next.near_stack_base = merge_lanes(regs.near_stack_base, write_data, write_strobe);
        end
        WORD_FAR_STACK_BASE: begin
          regs_next.far_stack_base = merge_lanes(regs.far_stack_base, write_data, write_strobe);
        end
        WORD_DFQ_BASE: begin
          regs_next.dfq_base = merge_lanes(regs.dfq_base, write_data, write_strobe);
        end
        WORD_POOL_PAGES: begin
          regs_next.pool_pages =
              GX_COUNT_W'(merge_lanes(DATA_W'(regs.pool_pages), write_data, write_strobe));
        end
        WORD_NEAR_FRAMES: begin
          regs_next.near_frames =
              GX_COUNT_W'(merge_lanes(DATA_W'(regs.near_frames), write_data, write_strobe));
        end
        WORD_FAR_FRAMES: begin
          regs_next.far_frames =
              GX_COUNT_W'(merge_lanes(DATA_W'(regs.far_frames), write_data, write_strobe));
        end
        WORD_CLASS_SHARE: begin
          regs_next.class_share =
              13'(merge_lanes(DATA_W'(regs.class_share), write_data, write_strobe));
        end
        WORD_EPOCH_PERIOD_LOG2: begin
          if (write_strobe[0]) begin
            regs_next.epoch_period_log2 = clamp_epoch_log2(write_data[4:0]);
          end
        end
        WORD_RATE_BURST: begin
          regs_next.rate_burst =
              GX_RATE_BURST_W'(merge_lanes(DATA_W'(regs.rate_burst), write_data, write_strobe));
        end
        WORD_RATE_WINDOW: begin
          regs_next.rate_window =
              GX_RATE_WINDOW_W'(merge_lanes(DATA_W'(regs.rate_window), write_data, write_strobe));
        end
        WORD_CREDIT_TIMEOUT: begin
          regs_next.credit_timeout = merge_lanes(regs.credit_timeout, write_data, write_strobe);
        end
        WORD_SCAN_INTERVAL: begin
          regs_next.scan_interval =
              16'(merge_lanes(DATA_W'(regs.scan_interval), write_data, write_strobe));
        end
        WORD_SAMPLE_LOG2: begin
          if (write_strobe[0]) begin
            regs_next.sample_log2 = write_data[3:0];
          end
        end
        WORD_POLICY_CTRL: begin
          if (write_strobe[0]) begin
            regs_next.promote_enable = write_data[0];
            regs_next.swap_enable = write_data[1];
          end
        end
        default: begin
        end
      endcase
    end

    if (host_write) begin
      if (write_decode.word >= WORD_EXT_FIRST) begin
        case (write_decode.word[1:0])
          EXT_BASE_PAGE_LO: begin
            extent.base_page[31:0] = merge_lanes(extent.base_page[31:0], write_data, write_strobe);
          end
          EXT_BASE_PAGE_HI: begin
            if (write_strobe[0]) begin
              extent.base_page[GX_HPAGE_W-1:32] = write_data[GX_HPAGE_W-33:0];
            end
          end
          EXT_PAGE_COUNT: begin
            extent.page_count = (GX_POOL_PAGE_W + 1)
                '(merge_lanes(DATA_W'(extent.page_count), write_data, write_strobe));
          end
          EXT_POOL_PAGE: begin
            extent.pool_page =
                GX_POOL_PAGE_W'(merge_lanes(DATA_W'(extent.pool_page), write_data, write_strobe));
          end
          default: begin
          end
        endcase
        host_config.extent[write_decode.extent] = extent;
      end else begin
        case (write_decode.word)
          WORD_HOST_POOL_BASE: begin
            host_config.pool_base = GX_POOL_PAGE_W
                '(merge_lanes(DATA_W'(host_config.pool_base), write_data, write_strobe));
            host_config.pool_base[GX_SLOT_IN_TLINE_W-1:0] = '0;
          end
          WORD_HOST_POOL_PAGES: begin
            host_config.pool_pages = (GX_POOL_PAGE_W + 1)
                '(merge_lanes(DATA_W'(host_config.pool_pages), write_data, write_strobe));
          end
          WORD_HOST_WEIGHT: begin
            if (write_strobe[0]) begin
              host_config.weight = write_data[GX_WEIGHT_W-1:0];
            end
          end
          WORD_HOST_TRACKER_MIN: begin
            host_config.tracker_min =
                9'(merge_lanes(DATA_W'(host_config.tracker_min), write_data, write_strobe));
          end
          WORD_HOST_TRACKER_MAX: begin
            host_config.tracker_max =
                9'(merge_lanes(DATA_W'(host_config.tracker_max), write_data, write_strobe));
          end
          WORD_HOST_LINE_QUOTA: begin
            host_config.line_quota =
                16'(merge_lanes(DATA_W'(host_config.line_quota), write_data, write_strobe));
          end
          WORD_HOST_MSHR_QUOTA: begin
            if (write_strobe[0]) begin
              host_config.mshr_quota = write_data[5:0];
            end
          end
          WORD_HOST_SLOT_LIMIT: begin
            if (write_strobe[0]) begin
              host_config.slot_limit = write_data[4:0];
            end
          end
          default: begin
          end
        endcase
      end
      regs_next.host[write_decode.host] = host_config;
    end
  end

  // Hold the register file
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs <= REGS_RESET;
    end else begin
      regs <= regs_next;
    end
  end

  // Command arguments
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arguments <= '0;
    end else if (global_write) begin
      case (write_decode.word)
        WORD_CMD_PAGE: begin
          arguments.page <=
              GX_POOL_PAGE_W'(merge_lanes(DATA_W'(arguments.page), write_data, write_strobe));
        end
        WORD_CMD_TARGET: begin
          if (write_strobe[0]) begin
            arguments.host <= write_data[GX_HOST_W-1:0];
          end
          if (write_strobe[1]) begin
            arguments.tier <= gx_tier_e'(write_data[8]);
          end
        end
        WORD_CMD_RESERVE: begin
          arguments.reserve <=
              GX_COUNT_W'(merge_lanes(DATA_W'(arguments.reserve), write_data, write_strobe));
        end
        WORD_CMD_CAP: begin
          arguments.cap <=
              GX_COUNT_W'(merge_lanes(DATA_W'(arguments.cap), write_data, write_strobe));
        end
        WORD_CMD_BUDGET: begin
          arguments.budget <= 16'(merge_lanes(DATA_W'(arguments.budget), write_data, write_strobe));
        end
        default: begin
        end
      endcase
    end
  end


`ifndef SYNTHESIS
  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(write_valid));

  a_write_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !$isunknown(
      {write_decode, write_strobe}
  ));

  a_epoch_log2_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs.epoch_period_log2 >= EPOCH_LOG2_MIN && regs.epoch_period_log2 <= EPOCH_LOG2_MAX);

  a_pool_base_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |=> regs.host[$past(
      write_decode.host
  )].pool_base[GX_SLOT_IN_TLINE_W-1:0] == '0);

  a_arguments_free_of_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) arguments.op == 3'd0 && arguments.id == '0);
`endif

endmodule

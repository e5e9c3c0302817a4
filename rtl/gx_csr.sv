// Control and status registers

module gx_csr
  import gx_pkg::*;
  import gx_csr_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned N_FAULT = 1,
    parameter int unsigned N_FATAL = 1,
    parameter int unsigned N_LOST = 1,
    // Only a testbench narrows the drop count, to reach its saturation
    parameter int unsigned DROPS_W = 32
) (
    input logic clk,
    input logic rst_n,

    // APB4 completer
    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    // Configuration to the units
    output gx_regs_t regs,
    output logic     fatal,

    // Command and completion queues
    output logic        cmd_valid,
    input  logic        cmd_ready,
    output gx_cmd_t     cmd,
    input  logic        cpl_valid,
    input  gx_cmd_cpl_t cpl,

    // Fault and fatal reports
    input logic      [N_FAULT-1:0] fault_valid,
    input gx_fault_t [N_FAULT-1:0] fault,
    input logic      [ N_LOST-1:0] fault_lost,
    input logic      [N_FATAL-1:0] fatal_set,

    // Table init
    output logic init_start,
    input  logic init_done,

    // Status
    input logic [GX_EPOCH_W-1:0] epoch_current,
    input logic [GX_COUNT_W-1:0] free_near,
    input logic [GX_COUNT_W-1:0] free_far,
    input logic [GX_COUNT_W-1:0] dfq_count,
    input logic [GX_COUNT_W-1:0] host_near_occupancy[CFG.hosts],
    input logic [GX_COUNT_W-1:0] host_reservation[CFG.hosts],
    input logic [GX_COUNT_W-1:0] host_cap[CFG.hosts],
    input logic [15:0] host_budget_left[CFG.hosts],
    input logic [4:0] host_threshold[CFG.hosts],
    input logic [CFG.hosts-1:0][GX_HIST_BINS-1:0][GX_HIST_W-1:0] hist,
    input logic [2:0] sample_drops
);

  // Sizes
  localparam int unsigned HOST_INDEX_W = gx_log2(CFG.hosts);
  localparam int unsigned SOURCES = N_FAULT + 1;
  localparam int unsigned INIT_SOURCE = N_FAULT;
  localparam int unsigned CMD_COUNT_W = $clog2(CFG.cmd_depth + 1);
  localparam int unsigned FAULT_COUNT_W = $clog2(CFG.fault_depth + 1);
  localparam int unsigned LOST_W = 16;
  localparam int unsigned INIT_GUARD_W = 2;
  localparam logic [INIT_GUARD_W-1:0] INIT_GUARD = 2'd2;
  localparam logic [GX_POOL_PAGE_W:0] POOL_PAGES_LIMIT = (GX_POOL_PAGE_W + 1)'(1) << GX_FRAME_W;
  localparam logic [DATA_W-1:0] BUILD_VALUE = (CFG.far_chans << 8) | (CFG.near_chans << 4) |
      CFG.hosts;

  // Interrupt causes
  localparam int unsigned INT_FAULT = 0;
  localparam int unsigned INT_CPL = 1;
  localparam int unsigned INT_FATAL = 2;
  localparam int unsigned INT_CREDIT_STALL = 3;
  localparam int unsigned INT_INIT_DONE = 4;
  localparam int unsigned INT_W = 5;

  // APB state
  logic setup_seen;
  logic complete;
  logic capture;
  decode_t setup_decode;
  decode_t access_decode;
  logic setup_error;
  logic access_error;
  logic [DATA_W-1:0] read_value;
  logic [DATA_W-1:0] file_read_data;
  logic write_fire;
  logic global_write;
  logic [HOST_INDEX_W-1:0] status_host;

  // Interrupts
  logic [INT_W-1:0] int_status;
  logic [INT_W-1:0] int_mask;
  logic [INT_W-1:0] int_set;
  logic [INT_W-1:0] int_clear;
  logic credit_stall_seen;

  // Command path
  gx_cmd_t arguments;
  logic cmd_op_valid;
  logic cmd_push_valid;
  logic cmd_push_ready;
  gx_cmd_t cmd_push;
  logic cmd_queued;
  logic [CMD_COUNT_W-1:0] cmd_queue_count;
  logic cmd_overflow;
  logic [CMD_COUNT_W-1:0] cpl_credit;
  logic cmd_fire;
  logic cpl_push_ready;
  logic cpl_head_valid;
  gx_cmd_cpl_t cpl_head;
  logic [CMD_COUNT_W-1:0] cpl_count;
  logic cpl_pop;
  logic cpl_pop_armed;

  // Fault log
  logic [SOURCES-1:0] arrive_valid;
  gx_fault_t [SOURCES-1:0] arrive_fault;
  logic log_head_valid;
  gx_fault_t log_head;
  logic [FAULT_COUNT_W-1:0] log_count;
  logic log_pop;
  logic log_pop_armed;
  logic [LOST_W-1:0] lost_count;
  logic [LOST_W-1:0] lost_read;

  // Dropped samples
  logic [DROPS_W-1:0] drops_count;
  logic [DROPS_W:0] drops_sum;
  logic [2:0] drops_last;
  logic drops_clear;

  // Table init and fatal
  logic init_busy;
  logic init_finished;
  logic init_refused;
  logic [INIT_GUARD_W-1:0] init_guard;
  logic init_request;
  logic init_oversize;
  logic init_refuse_report;
  logic fatal_seen;

  // Capture the setup phase
  // The read value, the decode and the error are taken at the end of the setup
  // phase, so the access phase only drives flops. An access phase entered
  // without a setup phase seen here (reset released mid-transfer) captures in
  // its first cycle and completes one cycle later.
  assign capture = psel && !setup_seen;
  assign complete = psel && penable && setup_seen;
  assign setup_decode = decode_address(paddr[15:2], CFG.hosts, CFG.extents);
  assign cmd_op_valid = pstrb[0] && (pwdata[2:0] == GX_CMD_PIN || pwdata[2:0] == GX_CMD_UNPIN ||
                                     pwdata[2:0] == GX_CMD_DEMOTE || pwdata[2:0] == GX_CMD_QUOTA);
  assign setup_error = (setup_decode.region == REGION_NONE) ||
      (pwrite && setup_decode.region == REGION_GLOBAL && setup_decode.word == WORD_CMD &&
       !cmd_op_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_seen <= 1'b0;
      access_decode <= '0;
      access_error <= 1'b0;
      prdata <= '0;
      cpl_pop_armed <= 1'b0;
      log_pop_armed <= 1'b0;
      lost_read <= '0;
      drops_clear <= 1'b0;
    end else if (capture) begin
      setup_seen <= 1'b1;
      access_decode <= setup_decode;
      access_error <= setup_error;
      prdata <= (pwrite || setup_error) ? '0 : read_value;
      cpl_pop_armed <= !pwrite && setup_decode.region == REGION_GLOBAL &&
          setup_decode.word == WORD_CPL && cpl_head_valid;
      log_pop_armed <= !pwrite && setup_decode.region == REGION_GLOBAL &&
          setup_decode.word == WORD_FAULT_INFO_HI && log_head_valid;
      lost_read <= (!pwrite && setup_decode.region == REGION_GLOBAL &&
                    setup_decode.word == WORD_FAULT_LOST) ? lost_count : '0;
      drops_clear <= !pwrite && setup_decode.region == REGION_GLOBAL &&
          setup_decode.word == WORD_SAMPLE_DROPS;
    end else if (complete) begin
      setup_seen <= 1'b0;
      cpl_pop_armed <= 1'b0;
      log_pop_armed <= 1'b0;
      lost_read <= '0;
      drops_clear <= 1'b0;
    end
  end

  assign pready = setup_seen;
  assign pslverr = setup_seen && access_error;
  assign write_fire = complete && pwrite && !access_error;
  assign global_write = write_fire && access_decode.region == REGION_GLOBAL;

  // Configuration registers
  gx_csr_file #(
      .CFG(CFG)
  ) u_file (
      .clk(clk),
      .rst_n(rst_n),
      .read_decode(setup_decode),
      .read_data(file_read_data),
      .write_valid(write_fire),
      .write_decode(access_decode),
      .write_data(pwdata),
      .write_strobe(pstrb),
      .regs(regs),
      .arguments(arguments)
  );

  // Read status and queues
  assign status_host = setup_decode.host[HOST_INDEX_W-1:0];

  always_comb begin
    read_value = '0;
    case (setup_decode.region)
      REGION_GLOBAL: begin
        case (setup_decode.word)
          WORD_BUILD: read_value = BUILD_VALUE;
          WORD_STATUS: read_value = DATA_W'({fatal_seen, init_refused, init_finished, init_busy});
          WORD_INT_STATUS: read_value = DATA_W'(int_status);
          WORD_INT_MASK: read_value = DATA_W'(int_mask);
          WORD_EPOCH: read_value = DATA_W'(epoch_current);
          WORD_FREE_NEAR: read_value = DATA_W'(free_near);
          WORD_FREE_FAR: read_value = DATA_W'(free_far);
          WORD_DFQ_COUNT: read_value = DATA_W'(dfq_count);
          WORD_QUEUE_STATUS: begin
            read_value[7:0] = 8'(CFG.cmd_depth) - 8'(cmd_queue_count);
            read_value[15:8] = 8'(cpl_count);
            read_value[23:16] = 8'(log_count);
            read_value[31] = cmd_overflow;
          end
          WORD_CPL: begin
            if (cpl_head_valid) begin
              read_value[2:0]  = cpl_head.op;
              read_value[6:4]  = cpl_head.status;
              read_value[15:8] = cpl_head.id;
              read_value[31]   = 1'b1;
            end
          end
          WORD_FAULT: begin
            if (log_head_valid) begin
              read_value[3:0]  = log_head.code;
              read_value[6:4]  = log_head.host;
              read_value[15:8] = log_head.tag;
              read_value[31]   = 1'b1;
            end
          end
          WORD_FAULT_INFO_LO: read_value = log_head_valid ? log_head.info[31:0] : '0;
          WORD_FAULT_INFO_HI: begin
            read_value = log_head_valid ? DATA_W'(log_head.info[GX_AXI_ADDR_W-1:32]) : '0;
          end
          WORD_FAULT_LOST: read_value = DATA_W'(lost_count);
          WORD_SAMPLE_DROPS: read_value = DATA_W'(drops_count);
          default: read_value = file_read_data;
        endcase
      end
      REGION_HOST_POLICY: read_value = DATA_W'(host_threshold[status_host]);
      REGION_HIST: read_value = DATA_W'(hist[status_host][setup_decode.word[3:0]]);
      REGION_HOST_STATUS: begin
        case (setup_decode.word[1:0])
          STATUS_NEAR_OCCUPANCY: read_value = DATA_W'(host_near_occupancy[status_host]);
          STATUS_RESERVATION: read_value = DATA_W'(host_reservation[status_host]);
          STATUS_CAP: read_value = DATA_W'(host_cap[status_host]);
          STATUS_BUDGET_LEFT: read_value = DATA_W'(host_budget_left[status_host]);
          default: read_value = '0;
        endcase
      end
      default: read_value = file_read_data;
    endcase
  end

  // Push a command
  assign cmd_push_valid = global_write && access_decode.word == WORD_CMD;

  always_comb begin
    cmd_push = arguments;
    cmd_push.op = gx_cmd_op_e'(pwdata[2:0]);
    cmd_push.id = pstrb[1] ? pwdata[15:8] : '0;
  end

  gx_fifo #(
      .T(gx_cmd_t),
      .DEPTH(CFG.cmd_depth)
  ) u_cmd_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(cmd_push_valid),
      .push_ready(cmd_push_ready),
      .push_data(cmd_push),
      .pop_valid(cmd_queued),
      .pop_ready(cmd_fire),
      .pop_data(cmd),
      .count(cmd_queue_count)
  );

  // Release a command only with completion room
  // Every command passed to the policy engine owns a completion entry until
  // software pops it, so the completion queue never refuses a completion.
  assign cmd_valid = cmd_queued && (cpl_credit != '0);
  assign cmd_fire  = cmd_valid && cmd_ready;

  gx_credit #(
      .MAX(CFG.cmd_depth),
      .INIT(CFG.cmd_depth),
      .TAKE_W(1),
      .GIVE_W(1)
  ) u_cpl_credit (
      .clk  (clk),
      .rst_n(rst_n),
      .take (cmd_fire),
      .give (cpl_pop),
      .avail(cpl_credit)
  );

  // Completion queue
  assign cpl_pop = complete && cpl_pop_armed;

  gx_fifo #(
      .T(gx_cmd_cpl_t),
      .DEPTH(CFG.cmd_depth)
  ) u_cpl_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(cpl_valid),
      .push_ready(cpl_push_ready),
      .push_data(cpl),
      .pop_valid(cpl_head_valid),
      .pop_ready(cpl_pop),
      .pop_data(cpl_head),
      .count(cpl_count)
  );

  // Table init
  // A bank lowers init_done at the edge that samples init_start, and the top
  // may add a register stage to the AND of the banks. The guard ignores
  // init_done for two cycles after the start to cover both.
  assign init_request = global_write && access_decode.word == WORD_CTRL && pstrb[0] &&
      pwdata[1] && !init_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_oversize <= 1'b0;
      init_start <= 1'b0;
      init_busy <= 1'b0;
      init_finished <= 1'b0;
      init_refused <= 1'b0;
      init_guard <= '0;
      init_refuse_report <= 1'b0;
    end else begin
      init_oversize <= (regs.pool_pages > regs.far_frames) || (regs.pool_pages > POOL_PAGES_LIMIT);
      init_start <= init_request && !init_oversize;
      init_refuse_report <= init_request && init_oversize;
      if (init_request) begin
        init_busy <= !init_oversize;
        init_finished <= 1'b0;
        init_refused <= init_oversize;
        init_guard <= INIT_GUARD;
      end else if (init_busy) begin
        if (init_guard != '0) begin
          init_guard <= init_guard - INIT_GUARD_W'(1);
        end else if (init_done) begin
          init_busy <= 1'b0;
          init_finished <= 1'b1;
        end
      end
    end
  end

  // Fatal status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_seen <= 1'b0;
    end else if (|fatal_set) begin
      fatal_seen <= 1'b1;
    end
  end

  assign fatal = fatal_seen;

  // Collect faults
  // The refused table-init reports through a source of its own, after the
  // sources of the units.
  always_comb begin
    arrive_valid[N_FAULT-1:0] = fault_valid;
    arrive_fault[N_FAULT-1:0] = fault;
    arrive_valid[INIT_SOURCE] = init_refuse_report;
    arrive_fault[INIT_SOURCE] = '0;
    arrive_fault[INIT_SOURCE].code = GX_FAULT_TABLE_INIT;
    arrive_fault[INIT_SOURCE].info = GX_AXI_ADDR_W'(regs.pool_pages);
  end

  gx_fault_log #(
      .SOURCES(SOURCES),
      .DEPTH  (CFG.fault_depth),
      .LOST_W (LOST_W),
      .DROPPED(N_LOST)
  ) u_fault_log (
      .clk(clk),
      .rst_n(rst_n),
      .arrive_valid(arrive_valid),
      .arrive_fault(arrive_fault),
      .dropped(fault_lost),
      .head_valid(log_head_valid),
      .head(log_head),
      .pop(log_pop),
      .count(log_count),
      .lost_count(lost_count),
      .lost_taken(complete ? lost_read : '0)
  );

  assign log_pop   = complete && log_pop_armed;

  // Count dropped samples
  // A read returns the count of its setup phase and completes one cycle
  // later, so what it leaves behind is the drops of those two cycles.
  assign drops_sum = (DROPS_W + 1)'(drops_count) + (DROPS_W + 1)'(sample_drops);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_count <= '0;
      drops_last  <= '0;
    end else begin
      drops_last <= sample_drops;
      if (complete && drops_clear) begin
        drops_count <= DROPS_W'(drops_last) + DROPS_W'(sample_drops);
      end else begin
        drops_count <= drops_sum[DROPS_W] ? '1 : drops_sum[DROPS_W-1:0];
      end
    end
  end

  // Interrupt causes
  always_comb begin
    credit_stall_seen = 1'b0;
    for (int source = 0; source < N_FAULT; source++) begin
      credit_stall_seen |= fault_valid[source] && fault[source].code == GX_FAULT_CREDIT_STALL;
    end
  end

  always_comb begin
    int_set = '0;
    int_set[INT_FAULT] = log_head_valid;
    int_set[INT_CPL] = cpl_head_valid;
    int_set[INT_FATAL] = |fatal_set;
    int_set[INT_CREDIT_STALL] = credit_stall_seen;
    int_set[INT_INIT_DONE] = init_busy && init_guard == '0 && init_done;
    int_clear = '0;
    if (global_write && access_decode.word == WORD_INT_STATUS && pstrb[0]) begin
      int_clear = pwdata[INT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status <= '0;
      int_mask <= '0;
      cmd_overflow <= 1'b0;
    end else begin
      int_status <= (int_status & ~int_clear) | int_set;
      if (global_write && access_decode.word == WORD_INT_MASK && pstrb[0]) begin
        int_mask <= pwdata[INT_W-1:0];
      end
      if (cmd_push_valid && !cmd_push_ready) begin
        cmd_overflow <= 1'b1;
      end else if (global_write && access_decode.word == WORD_QUEUE_STATUS && pstrb[3] &&
                   pwdata[31]) begin
        cmd_overflow <= 1'b0;
      end
    end
  end

  assign irq = |(int_status & int_mask);

  logic unused_inputs;
  assign unused_inputs = ^{pprot, paddr[1:0]};

`ifndef SYNTHESIS
  // Reset and APB protocol
  always @(posedge clk) begin
    if (!rst_n) begin
      a_no_ready_in_reset : assert (!pready);
    end
  end

  a_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && !penable && !setup_seen |=> psel && penable);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable && !setup_seen |=> $stable(
      {paddr, pwrite}
  ));

  a_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && !penable && !setup_seen && pwrite |=> $stable(
      {pwdata, pstrb}
  ));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {psel, cpl_valid, cmd_ready, fault_valid, fatal_set, init_done}
  ));

  // Command handshake
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));

  // Completions always find room
  a_cpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cpl_push_ready);

  a_cpl_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(cpl_credit) + 32'(cpl_count) <= CFG.cmd_depth);

  // Table init
  a_init_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) init_start |=> !init_start);

  a_init_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) init_start |-> init_busy);

  a_init_refused_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) init_refused |-> !init_busy);

  // Dropped samples
  a_drops_clear_access :
  assert property (@(posedge clk) disable iff (!rst_n) drops_clear |-> complete);

  a_drops_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sample_drops));

  a_fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) fatal |=> fatal);
`endif

endmodule

// Control unit testbench

module gx_control_tb;
  timeunit 1ns; timeprecision 1ps;
  import gx_pkg::*;

  localparam gx_cfg_t CFG = GX_CFG_LARGE;
  localparam gx_cfg_t SMALL = GX_CFG_SMALL;
  localparam int unsigned N_FAULT = 4;
  localparam int unsigned N_FATAL = 2;
  localparam int unsigned SOURCES = N_FAULT + 1;
  localparam int unsigned N_DROPPED = 6;
  localparam int unsigned LOG_DEPTH = 32;
  localparam int unsigned CMD_DEPTH = 8;
  localparam int unsigned PIN_ENTRIES = 64;
  localparam int unsigned FLIGHT_LIMIT = 16;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam real HALF_PERIOD = 1.25;

  // Register offsets, typed in from the register map
  localparam logic [15:0] BUILD = 16'h0000;
  localparam logic [15:0] CTRL = 16'h0004;
  localparam logic [15:0] STATUS = 16'h0008;
  localparam logic [15:0] INT_STATUS = 16'h000C;
  localparam logic [15:0] INT_MASK = 16'h0010;
  localparam logic [15:0] EPOCH = 16'h0014;
  localparam logic [15:0] FREE_NEAR = 16'h0018;
  localparam logic [15:0] FREE_FAR = 16'h001C;
  localparam logic [15:0] DFQ_COUNT = 16'h0020;
  localparam logic [15:0] POOL_PAGES = 16'h0058;
  localparam logic [15:0] NEAR_FRAMES = 16'h005C;
  localparam logic [15:0] FAR_FRAMES = 16'h0060;
  localparam logic [15:0] CLASS_SHARE = 16'h0064;
  localparam logic [15:0] EPOCH_PERIOD_LOG2 = 16'h0068;
  localparam logic [15:0] CMD_PAGE = 16'h0080;
  localparam logic [15:0] CMD_TARGET = 16'h0084;
  localparam logic [15:0] CMD_RESERVE = 16'h0088;
  localparam logic [15:0] CMD_CAP = 16'h008C;
  localparam logic [15:0] CMD_BUDGET = 16'h0090;
  localparam logic [15:0] CMD = 16'h0094;
  localparam logic [15:0] QUEUE_STATUS = 16'h0098;
  localparam logic [15:0] CPL = 16'h009C;
  localparam logic [15:0] FAULT = 16'h00A0;
  localparam logic [15:0] FAULT_INFO_LO = 16'h00A4;
  localparam logic [15:0] FAULT_INFO_HI = 16'h00A8;
  localparam logic [15:0] FAULT_LOST = 16'h00AC;
  localparam logic [15:0] POLICY_CTRL = 16'h0078;
  localparam logic [15:0] SAMPLE_DROPS = 16'h00B0;
  localparam logic [15:0] HOST_THRESHOLD = 16'h0300;
  localparam logic [15:0] HIST = 16'h0400;

  // Field values
  localparam logic [31:0] INT_FAULT = 32'h01;
  localparam logic [31:0] INT_CPL = 32'h02;
  localparam logic [31:0] INT_FATAL = 32'h04;
  localparam logic [31:0] INT_CREDIT_STALL = 32'h08;
  localparam logic [31:0] INT_INIT_DONE = 32'h10;
  localparam logic [31:0] STATUS_INIT_BUSY = 32'h1;
  localparam logic [31:0] STATUS_INIT_DONE = 32'h2;
  localparam logic [31:0] STATUS_INIT_REFUSED = 32'h4;
  localparam logic [31:0] STATUS_FATAL = 32'h8;
  localparam logic [2:0] OP_PIN = 3'd1;
  localparam logic [2:0] OP_UNPIN = 3'd2;
  localparam logic [2:0] OP_DEMOTE = 3'd3;
  localparam logic [2:0] OP_QUOTA = 3'd4;
  localparam logic [2:0] ST_DONE = 3'd0;
  localparam logic [2:0] ST_BUSY = 3'd1;
  localparam logic [2:0] ST_PINNED = 3'd2;
  localparam logic [2:0] ST_UNKNOWN_PAGE = 3'd3;
  localparam logic [2:0] ST_PIN_FULL = 3'd4;
  localparam logic [2:0] ST_BELOW_RESERVE = 3'd5;
  localparam logic [2:0] ST_INFEASIBLE = 3'd6;
  localparam logic [2:0] ST_FAILED = 3'd7;

  typedef enum int {
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_SPECIAL
  } access_e;

  typedef struct {
    logic [15:0] offset;
    string name;
    access_e access;
    logic [31:0] reset;
    logic [31:0] mask;
  } register_t;

  typedef struct {
    gx_mreq_t request;
    int unsigned age;
  } migration_t;

  // Clock and reset
  logic clk;
  logic rst_n;
  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // APB bus, shared by both builds except for the selects
  logic [15:0] paddr;
  logic psel;
  logic psel_small;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [31:0] prdata_small;
  logic pready_small;
  logic pslverr_small;
  logic irq;
  logic irq_small;

  // Unit connections
  gx_regs_t regs;
  gx_regs_t regs_small;
  logic fatal;
  logic fatal_small;
  logic cmd_valid;
  logic cmd_ready;
  gx_cmd_t cmd;
  logic cpl_valid;
  gx_cmd_cpl_t cpl;
  logic [N_FAULT-1:0] fault_valid;
  gx_fault_t [N_FAULT-1:0] fault;
  logic [N_DROPPED-1:0] fault_dropped;
  logic [N_FATAL-1:0] fatal_set;
  logic init_start;
  logic init_done;
  logic [GX_EPOCH_W-1:0] epoch_current;
  logic [GX_COUNT_W-1:0] free_near;
  logic [GX_COUNT_W-1:0] free_far;
  logic [GX_COUNT_W-1:0] dfq_count;
  logic epoch_advance;
  logic [GX_COUNT_W-1:0] host_near_occupancy[CFG.hosts];
  logic [GX_COUNT_W-1:0] host_reservation[CFG.hosts];
  logic [GX_COUNT_W-1:0] host_cap[CFG.hosts];
  logic [15:0] host_budget_left[CFG.hosts];
  logic mreq_valid;
  logic mreq_ready;
  gx_mreq_t mreq;
  logic mdone_valid;
  gx_mdone_t mdone;

  // Tracker and scanner stand-ins
  logic cand_read_valid;
  logic [GX_HOST_W-1:0] cand_read_host;
  logic [5:0] cand_read_index;
  logic cand_data_valid;
  logic [GX_HOST_W-1:0] cand_data_host;
  logic [5:0] cand_data_index;
  gx_hot_entry_t cand_data;
  logic forget_valid;
  logic [GX_HOST_W-1:0] forget_host;
  logic [GX_POOL_PAGE_W-1:0] forget_page;
  logic [CFG.hosts-1:0][GX_HIST_BINS-1:0][GX_HIST_W-1:0] hist;
  logic [2:0] sample_drops;
  logic [CFG.hosts-1:0] cold_valid;
  gx_cold_entry_t [CFG.hosts-1:0] cold_head;
  logic [CFG.hosts-1:0] cold_take;
  logic [4:0] host_threshold[CFG.hosts];

  // Small build, used for its address decode
  logic small_cmd_valid;
  gx_cmd_t small_cmd;
  logic small_init_start;
  logic [GX_COUNT_W-1:0] small_status[SMALL.hosts];
  logic [15:0] small_budget[SMALL.hosts];
  logic [4:0] small_threshold[SMALL.hosts];
  logic [SMALL.hosts-1:0][GX_HIST_BINS-1:0][GX_HIST_W-1:0] small_hist;
  logic [2:0] small_drops;

  gx_csr #(
      .CFG(CFG),
      .N_FAULT(N_FAULT),
      .N_FATAL(N_FATAL),
      .N_LOST(N_DROPPED)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .regs(regs),
      .fatal(fatal),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .cpl_valid(cpl_valid),
      .cpl(cpl),
      .fault_valid(fault_valid),
      .fault(fault),
      .fault_lost(fault_dropped),
      .fatal_set(fatal_set),
      .init_start(init_start),
      .init_done(init_done),
      .epoch_current(epoch_current),
      .free_near(free_near),
      .free_far(free_far),
      .dfq_count(dfq_count),
      .host_near_occupancy(host_near_occupancy),
      .host_reservation(host_reservation),
      .host_cap(host_cap),
      .host_budget_left(host_budget_left),
      .host_threshold(host_threshold),
      .hist(hist),
      .sample_drops(sample_drops)
  );

  gx_control_tracker #(
      .CFG(CFG)
  ) u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .epoch_advance(epoch_advance),
      .cand_read_valid(cand_read_valid),
      .cand_read_host(cand_read_host),
      .cand_read_index(cand_read_index),
      .cand_data_valid(cand_data_valid),
      .cand_data_host(cand_data_host),
      .cand_data_index(cand_data_index),
      .cand_data(cand_data),
      .forget_valid(forget_valid),
      .forget_host(forget_host),
      .forget_page(forget_page),
      .hist(hist),
      .sample_drops(sample_drops)
  );

  gx_control_scanner #(
      .CFG(CFG)
  ) u_scanner (
      .clk(clk),
      .rst_n(rst_n),
      .cold_valid(cold_valid),
      .cold_head(cold_head),
      .cold_take(cold_take)
  );

  gx_policy #(
      .CFG(CFG)
  ) u_policy (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .fatal(fatal),
      .init_start(init_start),
      .epoch_advance(epoch_advance),
      .free_near(free_near),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .cpl_valid(cpl_valid),
      .cpl(cpl),
      .mreq_valid(mreq_valid),
      .mreq_ready(mreq_ready),
      .mreq(mreq),
      .mdone_valid(mdone_valid),
      .mdone(mdone),
      .cand_read_valid(cand_read_valid),
      .cand_read_host(cand_read_host),
      .cand_read_index(cand_read_index),
      .cand_data_valid(cand_data_valid),
      .cand_data_host(cand_data_host),
      .cand_data_index(cand_data_index),
      .cand_data(cand_data),
      .forget_valid(forget_valid),
      .forget_host(forget_host),
      .forget_page(forget_page),
      .hist(hist),
      .cold_valid(cold_valid),
      .cold_head(cold_head),
      .cold_take(cold_take),
      .host_near_occupancy(host_near_occupancy),
      .host_reservation(host_reservation),
      .host_cap(host_cap),
      .host_budget_left(host_budget_left),
      .host_threshold(host_threshold)
  );

  always_comb begin
    for (int host = 0; host < SMALL.hosts; host++) begin
      small_status[host] = '0;
      small_budget[host] = '0;
      small_threshold[host] = 5'(host + 3);
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        small_hist[host][bin] = 16'(256 * host + bin);
      end
    end
  end

  gx_csr #(
      .CFG(SMALL),
      .N_FAULT(1),
      .N_FATAL(1),
      .DROPS_W(8)
  ) u_csr_small (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel_small),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata_small),
      .pready(pready_small),
      .pslverr(pslverr_small),
      .irq(irq_small),
      .regs(regs_small),
      .fatal(fatal_small),
      .cmd_valid(small_cmd_valid),
      .cmd_ready(1'b0),
      .cmd(small_cmd),
      .cpl_valid(1'b0),
      .cpl('0),
      .fault_valid(1'b0),
      .fault('0),
      .fault_lost('0),
      .fatal_set(1'b0),
      .init_start(small_init_start),
      .init_done(1'b0),
      .epoch_current('0),
      .free_near('0),
      .free_far('0),
      .dfq_count('0),
      .host_near_occupancy(small_status),
      .host_reservation(small_status),
      .host_cap(small_status),
      .host_budget_left(small_budget),
      .host_threshold(small_threshold),
      .hist(small_hist),
      .sample_drops(small_drops)
  );

  // Checks and progress
  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [cycle %0d] %s", cycle, what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // APB driver
  // One process owns the bus and serves requests in order. Inputs change at
  // the falling edge and outputs are sampled there, so the rising edge sees
  // stable values in both directions.
  typedef struct {
    bit write;
    logic [15:0] address;
    logic [31:0] data;
    logic [3:0] strobe;
    bit use_small;
    bit no_error;
    bit compare;
    logic [31:0] expected;
    string what;
  } apb_request_t;

  apb_request_t apb_requests[$];
  logic [31:0] apb_read_data[int unsigned];
  bit apb_error[int unsigned];
  int unsigned apb_issued;
  int unsigned apb_served;
  event apb_done;

  initial begin
    apb_issued = 0;
    apb_served = 0;
    forever begin
      apb_request_t request;
      wait (apb_requests.size() > 0);
      request = apb_requests.pop_front();
      @(negedge clk);
      paddr = request.address;
      pwrite = request.write;
      pwdata = request.data;
      pstrb = request.write ? request.strobe : 4'h0;
      pprot = 3'($urandom);
      psel = !request.use_small;
      psel_small = request.use_small;
      penable = 1'b0;
      @(negedge clk);
      penable = 1'b1;
      while (!(request.use_small ? pready_small : pready)) begin
        @(negedge clk);
      end
      apb_read_data[apb_served] = request.use_small ? prdata_small : prdata;
      apb_error[apb_served] = request.use_small ? pslverr_small : pslverr;
      if (request.no_error) begin
        check(!apb_error[apb_served], $sformatf(
              "%s 0x%04h gets no error", request.write ? "write" : "read", request.address));
      end
      if (request.compare) begin
        check(apb_read_data[apb_served] == request.expected, $sformatf(
              "%s: 0x%04h reads 0x%08h, expected 0x%08h",
              request.what,
              request.address,
              apb_read_data[apb_served],
              request.expected
              ));
      end
      @(posedge clk);
      #(HALF_PERIOD / 4);
      psel = 1'b0;
      psel_small = 1'b0;
      penable = 1'b0;
      apb_served++;
      ->apb_done;
    end
  end

  task automatic apb_post(input apb_request_t request, output logic [31:0] rdata, output bit error);
    int unsigned ticket;
    ticket = apb_issued;
    apb_issued++;
    apb_requests.push_back(request);
    while (apb_served <= ticket) begin
      @(apb_done);
    end
    rdata = apb_read_data[ticket];
    error = apb_error[ticket];
    apb_read_data.delete(ticket);
    apb_error.delete(ticket);
  endtask

  task automatic apb_access(input bit write, input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, input bit use_small,
                            output logic [31:0] rdata, output bit error);
    apb_request_t request;
    request = '{write, address, data, strobe, use_small, 1'b0, 1'b0, '0, ""};
    apb_post(request, rdata, error);
  endtask

  task automatic write_register(input logic [15:0] address, input logic [31:0] data);
    apb_request_t request;
    logic [31:0] unused;
    bit error;
    request = '{1'b1, address, data, 4'hF, 1'b0, 1'b1, 1'b0, '0, ""};
    apb_post(request, unused, error);
  endtask

  task automatic read_register(input logic [15:0] address, output logic [31:0] data);
    apb_request_t request;
    bit error;
    request = '{1'b0, address, '0, 4'h0, 1'b0, 1'b1, 1'b0, '0, ""};
    apb_post(request, data, error);
  endtask

  task automatic expect_register(input logic [15:0] address, input logic [31:0] expected,
                                 input string what);
    apb_request_t request;
    logic [31:0] data;
    bit error;
    request = '{1'b0, address, '0, 4'h0, 1'b0, 1'b1, 1'b1, expected, what};
    apb_post(request, data, error);
  endtask

  // Register table of the large build
  register_t registers[$];

  function automatic void add_register(logic [15:0] offset, string name, access_e access,
                                       logic [31:0] reset, logic [31:0] mask);
    register_t entry;
    entry.offset = offset;
    entry.name   = name;
    entry.access = access;
    entry.reset  = reset;
    entry.mask   = mask;
    registers.push_back(entry);
  endfunction

  function automatic void build_register_table();
    add_register(16'h0000, "BUILD", ACCESS_RO, 32'h0000_0228, '0);
    add_register(16'h0004, "CTRL", ACCESS_SPECIAL, 32'h0, 32'h1);
    add_register(16'h0008, "STATUS", ACCESS_RO, 32'h0, '0);
    add_register(16'h000C, "INT_STATUS", ACCESS_SPECIAL, 32'h0, 32'h1F);
    add_register(16'h0010, "INT_MASK", ACCESS_RW, 32'h0, 32'h1F);
    add_register(16'h0014, "EPOCH", ACCESS_RO, 32'h0, '0);
    add_register(16'h0018, "FREE_NEAR", ACCESS_RO, 32'h0, '0);
    add_register(16'h001C, "FREE_FAR", ACCESS_RO, 32'h0, '0);
    add_register(16'h0020, "DFQ_COUNT", ACCESS_RO, 32'h0, '0);
    add_register(16'h0040, "TABLE_BASE", ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add_register(16'h0044, "NEAR_BASE", ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add_register(16'h0048, "FAR_BASE", ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add_register(16'h004C, "NEAR_STACK_BASE", ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add_register(16'h0050, "FAR_STACK_BASE", ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add_register(16'h0054, "DFQ_BASE", ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add_register(16'h0058, "POOL_PAGES", ACCESS_RW, 32'h0, 32'h3FFF_FFFF);
    add_register(16'h005C, "NEAR_FRAMES", ACCESS_RW, 32'h0, 32'h3FFF_FFFF);
    add_register(16'h0060, "FAR_FRAMES", ACCESS_RW, 32'h0, 32'h3FFF_FFFF);
    add_register(16'h0064, "CLASS_SHARE", ACCESS_RW, 32'h200, 32'h1FFF);
    add_register(16'h0068, "EPOCH_PERIOD_LOG2", ACCESS_SPECIAL, 32'h16, 32'h1F);
    add_register(16'h006C, "CREDIT_TIMEOUT", ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add_register(16'h0070, "SCAN_INTERVAL", ACCESS_RW, 32'h0, 32'hFFFF);
    add_register(16'h0074, "SAMPLE_LOG2", ACCESS_RW, 32'h0, 32'hF);
    add_register(16'h0078, "POLICY_CTRL", ACCESS_RW, 32'h0, 32'h3);
    add_register(16'h0080, "CMD_PAGE", ACCESS_RW, 32'h0, 32'h1FFF_FFFF);
    add_register(16'h0084, "CMD_TARGET", ACCESS_RW, 32'h0, 32'h107);
    add_register(16'h0088, "CMD_RESERVE", ACCESS_RW, 32'h0, 32'h3FFF_FFFF);
    add_register(16'h008C, "CMD_CAP", ACCESS_RW, 32'h0, 32'h3FFF_FFFF);
    add_register(16'h0090, "CMD_BUDGET", ACCESS_RW, 32'h0, 32'hFFFF);
    add_register(16'h0094, "CMD", ACCESS_SPECIAL, 32'h0, '0);
    add_register(16'h0098, "QUEUE_STATUS", ACCESS_SPECIAL, 32'h0000_0008, '0);
    add_register(16'h009C, "CPL", ACCESS_SPECIAL, 32'h0, '0);
    add_register(16'h00A0, "FAULT", ACCESS_RO, 32'h0, '0);
    add_register(16'h00A4, "FAULT_INFO_LO", ACCESS_RO, 32'h0, '0);
    add_register(16'h00A8, "FAULT_INFO_HI", ACCESS_SPECIAL, 32'h0, '0);
    add_register(16'h00AC, "FAULT_LOST", ACCESS_SPECIAL, 32'h0, '0);
    add_register(16'h00B0, "SAMPLE_DROPS", ACCESS_SPECIAL, 32'h0, '0);
    for (int host = 0; host < 8; host++) begin
      logic [15:0] status_base;
      logic [15:0] config_base;
      status_base = 16'h0200 + 16'(16 * host);
      config_base = 16'h1000 + 16'(256 * host);
      add_register(status_base + 16'h0, $sformatf("HOST_NEAR_OCCUPANCY[%0d]", host), ACCESS_RO,
                   32'h0, '0);
      add_register(status_base + 16'h4, $sformatf("HOST_RESERVATION[%0d]", host), ACCESS_RO, 32'h0,
                   '0);
      add_register(status_base + 16'h8, $sformatf("HOST_CAP[%0d]", host), ACCESS_RO, 32'h0, '0);
      add_register(status_base + 16'hC, $sformatf("HOST_BUDGET_LEFT[%0d]", host), ACCESS_RO, 32'h0,
                   '0);
      add_register(HOST_THRESHOLD + 16'(16 * host), $sformatf("HOST_THRESHOLD[%0d]", host),
                   ACCESS_RO, 32'h10, '0);
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        add_register(HIST + 16'(64 * host + 4 * bin), $sformatf("HIST[%0d][%0d]", host, bin),
                     ACCESS_RO, 32'h0, '0);
      end
      add_register(config_base + 16'h00, $sformatf("HOST_POOL_BASE[%0d]", host), ACCESS_RW, 32'h0,
                   32'h1FFF_FFF0);
      add_register(config_base + 16'h04, $sformatf("HOST_POOL_PAGES[%0d]", host), ACCESS_RW, 32'h0,
                   32'h3FFF_FFFF);
      add_register(config_base + 16'h08, $sformatf("HOST_WEIGHT[%0d]", host), ACCESS_RW, 32'h1,
                   32'hFF);
      add_register(config_base + 16'h0C, $sformatf("HOST_TRACKER_MIN[%0d]", host), ACCESS_RW, 32'h0,
                   32'h1FF);
      add_register(config_base + 16'h10, $sformatf("HOST_TRACKER_MAX[%0d]", host), ACCESS_RW, 32'h0,
                   32'h1FF);
      add_register(config_base + 16'h14, $sformatf("HOST_LINE_QUOTA[%0d]", host), ACCESS_RW, 32'h0,
                   32'hFFFF);
      add_register(config_base + 16'h18, $sformatf("HOST_MSHR_QUOTA[%0d]", host), ACCESS_RW, 32'h0,
                   32'h3F);
      add_register(config_base + 16'h1C, $sformatf("HOST_SLOT_LIMIT[%0d]", host), ACCESS_RW, 32'h0,
                   32'h1F);
      for (int extent = 0; extent < 8; extent++) begin
        logic [15:0] extent_base;
        extent_base = config_base + 16'h40 + 16'(16 * extent);
        add_register(extent_base + 16'h0, $sformatf("EXT_BASE_PAGE_LO[%0d][%0d]", host, extent),
                     ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
        add_register(extent_base + 16'h4, $sformatf("EXT_BASE_PAGE_HI[%0d][%0d]", host, extent),
                     ACCESS_RW, 32'h0, 32'hFF);
        add_register(extent_base + 16'h8, $sformatf("EXT_PAGE_COUNT[%0d][%0d]", host, extent),
                     ACCESS_RW, 32'h0, 32'h3FFF_FFFF);
        add_register(extent_base + 16'hC, $sformatf("EXT_POOL_PAGE[%0d][%0d]", host, extent),
                     ACCESS_RW, 32'h0, 32'h1FFF_FFFF);
      end
    end
  endfunction

  // Fault log reference model
  // One buffer per source, round robin drain into a log of LOG_DEPTH entries
  // while it has room, as the register map describes. The table-init source
  // is the last one.
  bit model_valid[SOURCES];
  gx_fault_t model_buffer[SOURCES];
  int unsigned model_pointer;
  gx_fault_t model_log[$];
  gx_fault_t model_popped[$];
  longint unsigned model_lost;
  bit model_pop_armed;
  bit model_expect_refuse;
  bit model_refuse_arrive;
  gx_fault_t model_refuse_fault;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int source = 0; source < SOURCES; source++) begin
        model_valid[source] = 1'b0;
      end
      model_pointer = 0;
      model_log.delete();
      model_lost = 0;
      model_pop_armed = 1'b0;
      model_refuse_arrive = 1'b0;
    end else begin
      int drained;
      bit arrive[SOURCES];
      gx_fault_t arrival[SOURCES];
      bit log_pop;
      bit complete;
      bit head_valid;

      // Watch the bus
      complete = psel && penable && pready;
      head_valid = model_log.size() > 0;
      log_pop = complete && !pwrite && paddr == FAULT_INFO_HI && model_pop_armed;

      // Drain one buffer while the log has room
      drained = -1;
      if (model_log.size() < LOG_DEPTH) begin
        for (int step = 0; step < SOURCES; step++) begin
          int source;
          source = (model_pointer + step) % SOURCES;
          if (drained < 0 && model_valid[source]) begin
            drained = source;
          end
        end
        if (drained >= 0) begin
          model_log.push_back(model_buffer[drained]);
          model_valid[drained] = 1'b0;
          model_pointer = (drained + 1) % SOURCES;
        end
      end

      // Pop the head for the bus
      if (log_pop) begin
        check(model_log.size() > 0, "fault model has an entry to pop");
        if (model_log.size() > 0) begin
          model_popped.push_back(model_log.pop_front());
        end
      end
      if (psel && !penable) begin
        model_pop_armed = (paddr == FAULT_INFO_HI) && !pwrite && head_valid;
      end else if (complete) begin
        model_pop_armed = 1'b0;
      end

      // Take arrivals
      for (int source = 0; source < N_FAULT; source++) begin
        arrive[source]  = fault_valid[source];
        arrival[source] = fault[source];
      end
      arrive[N_FAULT]  = model_refuse_arrive;
      arrival[N_FAULT] = model_refuse_fault;
      model_lost += $countones(fault_dropped);
      for (int source = 0; source < SOURCES; source++) begin
        if (arrive[source]) begin
          if (model_valid[source]) begin
            model_lost++;
          end else begin
            model_valid[source]  = 1'b1;
            model_buffer[source] = arrival[source];
          end
        end
      end

      // A refused table-init reports in the cycle after its write
      model_refuse_arrive = complete && pwrite && paddr == CTRL && pstrb[0] && pwdata[1] &&
          model_expect_refuse;
    end
  end

  // Migration engine stub
  logic stub_ready;
  bit stub_auto;
  gx_mdone_status_e stub_auto_status;
  int unsigned stub_auto_delay;
  migration_t running[$];
  gx_mreq_t accepted[$];
  gx_mdone_t done_queue[$];

  assign mreq_ready = stub_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running.delete();
    end else begin
      for (int index = 0; index < running.size(); index++) begin
        running[index].age++;
      end
      if (mreq_valid && mreq_ready) begin
        migration_t entry;
        for (int index = 0; index < running.size(); index++) begin
          check(running[index].request.page != mreq.page, $sformatf(
                "one migration per page in flight (page %0d)", mreq.page));
        end
        check(running.size() < FLIGHT_LIMIT, "at most 16 migrations in flight");
        check(regs.enable && !fatal, "no migration requested while disabled or fatal");
        entry.request = mreq;
        entry.age = 0;
        running.push_back(entry);
        accepted.push_back(mreq);
      end
    end
  end

  // Drive migration ends, one per cycle
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdone_valid <= 1'b0;
      mdone <= '0;
      done_queue.delete();
    end else begin
      gx_mdone_t next_done;
      bit have_done;
      have_done = 1'b0;
      next_done = '0;
      if (done_queue.size() > 0) begin
        next_done = done_queue.pop_front();
        have_done = 1'b1;
      end else if (stub_auto) begin
        for (int index = 0; index < running.size(); index++) begin
          if (!have_done && running[index].age >= stub_auto_delay) begin
            next_done.status = stub_auto_status;
            next_done.reason = running[index].request.reason;
            next_done.host = running[index].request.host;
            next_done.page = running[index].request.page;
            next_done.dst_tier = running[index].request.dst_tier;
            running.delete(index);
            have_done = 1'b1;
          end
        end
      end
      mdone_valid <= have_done;
      mdone <= next_done;
    end
  end

  task automatic finish_migration(input logic [GX_POOL_PAGE_W-1:0] page,
                                  input gx_mdone_status_e status);
    bit found;
    found = 1'b0;
    for (int index = 0; index < running.size(); index++) begin
      if (!found && running[index].request.page == page) begin
        gx_mdone_t entry;
        entry.status = status;
        entry.reason = running[index].request.reason;
        entry.host = running[index].request.host;
        entry.page = page;
        entry.dst_tier = running[index].request.dst_tier;
        done_queue.push_back(entry);
        running.delete(index);
        found = 1'b1;
      end
    end
    check(found, $sformatf("page %0d has a running migration to finish", page));
    repeat (2) @(posedge clk);
  endtask

  // Table-init stub of the banks
  // The banks lower their done flag at the edge that samples init_start, and
  // a register stage after their AND delays it by one more cycle, the latest
  // that the control block tolerates.
  int unsigned init_delay;
  int unsigned init_starts;
  int unsigned init_countdown;
  logic bank_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_done <= 1'b0;
      init_done <= 1'b0;
      init_starts <= 0;
      init_countdown <= 0;
    end else begin
      init_done <= bank_done;
      if (init_start) begin
        bank_done <= 1'b0;
        init_starts <= init_starts + 1;
        init_countdown <= init_delay;
      end else if (init_countdown > 1) begin
        init_countdown <= init_countdown - 1;
      end else if (init_countdown == 1) begin
        init_countdown <= 0;
        bank_done <= 1'b1;
      end
    end
  end

  // Command helpers
  int unsigned next_id;

  task automatic send_command(input logic [2:0] op, input logic [GX_POOL_PAGE_W-1:0] page,
                              input logic tier, input logic [2:0] host, input logic [29:0] reserve,
                              input logic [29:0] cap, input logic [15:0] budget,
                              output logic [7:0] id);
    logic [15:0] addresses[6];
    logic [31:0] values[6];
    id = 8'(next_id);
    next_id++;
    addresses = '{CMD_PAGE, CMD_TARGET, CMD_RESERVE, CMD_CAP, CMD_BUDGET, CMD};
    values = '{
        32'(page),
        {23'd0, tier, 5'd0, host},
        32'(reserve),
        32'(cap),
        32'(budget),
        {16'd0, id, 5'd0, op}
    };
    for (int index = 0; index < 6; index++) begin
      write_register(addresses[index], values[index]);
    end
  endtask

  task automatic wait_completion(input logic [7:0] id, input logic [2:0] op,
                                 input logic [2:0] status, input string what);
    logic [31:0] data;
    int unsigned polls;
    polls = 0;
    data  = '0;
    while (!data[31] && polls < 400) begin
      read_register(CPL, data);
      polls++;
    end
    check(data[31], $sformatf("%s: a completion arrives", what));
    check(data[15:8] == id && data[2:0] == op && data[6:4] == status, $sformatf(
          "%s: completion id %0d op %0d status %0d, expected id %0d op %0d status %0d",
          what,
          data[15:8],
          data[2:0],
          data[6:4],
          id,
          op,
          status
          ));
  endtask

  task automatic expect_no_completion(input string what);
    logic [31:0] data;
    read_register(CPL, data);
    check(!data[31], $sformatf("%s: no completion yet", what));
  endtask

  task automatic run_command(input logic [2:0] op, input logic [GX_POOL_PAGE_W-1:0] page,
                             input logic tier, input logic [2:0] status, input string what);
    logic [7:0] id;
    send_command(op, page, tier, 3'd0, '0, '0, '0, id);
    wait_completion(id, op, status, what);
  endtask

  task automatic run_quota(input logic [2:0] host, input logic [29:0] reserve,
                           input logic [29:0] cap, input logic [15:0] budget,
                           input logic [2:0] status, input string what);
    logic [7:0] id;
    send_command(OP_QUOTA, '0, 1'b0, host, reserve, cap, budget, id);
    wait_completion(id, OP_QUOTA, status, what);
  endtask

  task automatic expect_request(input gx_mreq_reason_e reason, input logic [2:0] host,
                                input logic [GX_POOL_PAGE_W-1:0] page, input gx_tier_e tier,
                                input string what);
    int unsigned waited;
    waited = 0;
    while (accepted.size() == 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    check(accepted.size() == 1, $sformatf("%s: exactly one migration request", what));
    if (accepted.size() > 0) begin
      gx_mreq_t request;
      request = accepted.pop_front();
      check(
          request.reason == reason && request.host == host && request.page == page &&
                request.dst_tier == tier,
          $sformatf(
          "%s: request reason %0d host %0d page %0d tier %0d",
          what,
          request.reason,
          request.host,
          request.page,
          request.dst_tier
          ));
    end
    accepted.delete();
  endtask

  task automatic pulse_fault(input int unsigned source, input gx_fault_t value);
    @(negedge clk);
    fault_valid[source] = 1'b1;
    fault[source] = value;
    @(negedge clk);
    fault_valid[source] = 1'b0;
  endtask

  function automatic gx_fault_t random_fault(int unsigned source);
    gx_fault_t value;
    value.code = gx_fault_code_e'(4'($urandom_range(0, 8)));
    value.host = 3'($urandom);
    value.tag = 8'($urandom);
    value.info = {12'($urandom), 32'($urandom)};
    value.host[0] = source[0];
    return value;
  endfunction

  task automatic read_fault(output gx_fault_t value, output bit valid);
    logic [31:0] head;
    logic [31:0] low;
    logic [31:0] high;
    read_register(FAULT, head);
    read_register(FAULT_INFO_LO, low);
    read_register(FAULT_INFO_HI, high);
    valid = head[31];
    value.code = gx_fault_code_e'(head[3:0]);
    value.host = head[6:4];
    value.tag = head[15:8];
    value.info = {high[11:0], low};
    if (!valid) begin
      check(head == '0 && low == '0 && high == '0, "an empty fault log reads 0");
    end
  endtask

  // Compare FAULT_LOST with the model's count, and count again from 0
  task automatic check_fault_lost();
    logic [31:0] data;
    longint unsigned expected;
    expected = model_lost;
    read_register(FAULT_LOST, data);
    check(longint'(data) == expected, $sformatf("FAULT_LOST %0d, model %0d", data, expected));
    model_lost = 0;
  endtask

  // Drain the log and compare every entry with the model
  task automatic drain_fault_log(input string what);
    gx_fault_t value;
    bit valid;
    int unsigned entries;
    entries = 0;
    valid   = 1'b1;
    while (valid) begin
      read_fault(value, valid);
      if (valid) begin
        entries++;
        check(model_popped.size() > 0, $sformatf("%s: model expects entry %0d", what, entries));
        if (model_popped.size() > 0) begin
          gx_fault_t expected;
          expected = model_popped.pop_front();
          check(value == expected, $sformatf(
                "%s: entry %0d code %0d host %0d tag %0d info %0h, expected %0d %0d %0d %0h",
                what,
                entries,
                value.code,
                value.host,
                value.tag,
                value.info,
                expected.code,
                expected.host,
                expected.tag,
                expected.info
                ));
        end
      end
    end
    check(model_log.size() == 0 && model_popped.size() == 0, $sformatf(
          "%s: model log empty after %0d entries", what, entries));
  endtask

  task automatic set_defaults();
    psel = 1'b0;
    psel_small = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    fault_valid = '0;
    fault = '0;
    fault_dropped = '0;
    fatal_set = '0;
    epoch_current = '0;
    free_near = '0;
    free_far = '0;
    dfq_count = '0;
    epoch_advance = 1'b0;
    small_drops = 3'd0;
    stub_ready = 1'b1;
    stub_auto = 1'b0;
    stub_auto_status = GX_MDONE_IN_PLACE;
    stub_auto_delay = 4;
    init_delay = 20;
    model_expect_refuse = 1'b0;
    model_refuse_fault = '0;
  endtask

  // Reset with an APB transfer across the release
  // With held_access the access phase is on the bus through reset. Otherwise
  // the setup phase sits in the first cycle after the release. Either way the
  // transfer must not complete at the first rising edge after the release.
  task automatic reset_with_access(input bit held_access, input logic [15:0] address,
                                   input logic [31:0] expected, input string what);
    int unsigned wait_cycles;
    @(negedge clk);
    rst_n = 1'b0;
    paddr = address;
    pwrite = 1'b0;
    pstrb = '0;
    psel = held_access;
    penable = held_access;
    repeat (3) begin
      @(negedge clk);
      check(!pready, $sformatf("%s: pready low in reset", what));
    end
    rst_n = 1'b1;
    psel  = 1'b1;
    #(HALF_PERIOD / 4);
    check(!pready, $sformatf("%s: pready low in the first cycle after reset", what));
    @(negedge clk);
    penable = 1'b1;
    wait_cycles = 0;
    while (!pready && wait_cycles < 4) begin
      @(negedge clk);
      wait_cycles++;
    end
    check(pready && prdata == expected && !pslverr && wait_cycles == 0, $sformatf(
          "%s: access completes at the second edge with 0x%08h (got 0x%08h, %0d waits)",
          what,
          expected,
          prdata,
          wait_cycles
          ));
    @(posedge clk);
    #(HALF_PERIOD / 4);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Tests
  task automatic test_reset_values();
    int unsigned mismatches;
    $display("[%0d] test: reset value of every register", cycle);
    mismatches = 0;
    foreach (registers[index]) begin
      logic [31:0] data;
      read_register(registers[index].offset, data);
      if (data != registers[index].reset) begin
        mismatches++;
        check(
            1'b0, $sformatf(
            "%s reset 0x%08h, expected 0x%08h", registers[index].name, data, registers[index].reset
            ));
      end
    end
    check(mismatches == 0, $sformatf("%0d registers read their reset values", registers.size()));
  endtask

  task automatic test_read_write();
    logic [31:0] shadow[logic [15:0]];
    $display("[%0d] test: read and write of every RW register, writes to RO registers", cycle);

    // Write everything with random data
    foreach (registers[index]) begin
      logic [31:0] value;
      value = $urandom;
      if (registers[index].access == ACCESS_RW) begin
        write_register(registers[index].offset, value);
        shadow[registers[index].offset] = value & registers[index].mask;
      end else if (registers[index].access == ACCESS_RO) begin
        write_register(registers[index].offset, value);
        shadow[registers[index].offset] = registers[index].reset;
      end
    end

    // Read back
    foreach (registers[index]) begin
      if (registers[index].access != ACCESS_SPECIAL) begin
        expect_register(registers[index].offset, shadow[registers[index].offset],
                        registers[index].name);
      end
    end

    // Partial strobes
    $display("[%0d] test: pstrb byte lanes on RW registers", cycle);
    foreach (registers[index]) begin
      if (registers[index].access == ACCESS_RW) begin
        logic [31:0] value;
        logic [3:0] strobe;
        logic [31:0] merged;
        logic [31:0] unused;
        bit error;
        value  = $urandom;
        strobe = 4'($urandom);
        merged = shadow[registers[index].offset];
        for (int lane = 0; lane < 4; lane++) begin
          if (strobe[lane]) begin
            merged[8*lane+:8] = value[8*lane+:8];
          end
        end
        merged &= registers[index].mask;
        apb_access(1'b1, registers[index].offset, value, strobe, 1'b0, unused, error);
        check(!error, "strobed write gets no error");
        shadow[registers[index].offset] = merged;
        expect_register(registers[index].offset, merged, $sformatf(
                        "%s strobe %b", registers[index].name, strobe));
      end
    end
  endtask

  task automatic test_special_fields();
    $display("[%0d] test: epoch period clamp, CTRL, reserved bits", cycle);
    write_register(EPOCH_PERIOD_LOG2, 32'd5);
    expect_register(EPOCH_PERIOD_LOG2, 32'd12, "epoch period below range");
    write_register(EPOCH_PERIOD_LOG2, 32'd0);
    expect_register(EPOCH_PERIOD_LOG2, 32'd12, "epoch period zero");
    write_register(EPOCH_PERIOD_LOG2, 32'd27);
    expect_register(EPOCH_PERIOD_LOG2, 32'd26, "epoch period above range");
    write_register(EPOCH_PERIOD_LOG2, 32'hFFFF_FFFF);
    expect_register(EPOCH_PERIOD_LOG2, 32'd26, "epoch period all ones");
    write_register(EPOCH_PERIOD_LOG2, 32'd17);
    expect_register(EPOCH_PERIOD_LOG2, 32'd17, "epoch period in range");
    write_register(EPOCH_PERIOD_LOG2, 32'd12);
    expect_register(EPOCH_PERIOD_LOG2, 32'd12, "epoch period lower bound");
    write_register(EPOCH_PERIOD_LOG2, 32'd26);
    expect_register(EPOCH_PERIOD_LOG2, 32'd26, "epoch period upper bound");
    write_register(CTRL, 32'hFFFF_FFFD);
    expect_register(CTRL, 32'h1, "CTRL keeps ENABLE only");
    write_register(CTRL, 32'h0);
    expect_register(CTRL, 32'h0, "CTRL cleared");
    expect_register(CMD, 32'h0, "CMD reads 0");
  endtask

  task automatic test_unmapped();
    logic [15:0] holes[$];
    logic [31:0] data;
    logic [31:0] share;
    bit error;
    $display("[%0d] test: PSLVERR on unmapped addresses", cycle);
    read_register(CLASS_SHARE, share);
    holes = '{
        16'h0024,
        16'h003C,
        16'h00BC,
        16'h00B4,
        16'h00FC,
        16'h0100,
        16'h01FC,
        16'h0280,
        16'h02F0,
        16'h0304,
        16'h0308,
        16'h037C,
        16'h0380,
        16'h03F0,
        16'h0600,
        16'h07FC,
        16'h0FFC,
        16'h1020,
        16'h103C,
        16'h10C0,
        16'h10FC,
        16'h1720,
        16'h17C0,
        16'h1800,
        16'h1FFC,
        16'h2000,
        16'h8000,
        16'hFFFC
    };
    foreach (holes[index]) begin
      apb_access(1'b1, holes[index], 32'hFFFF_FFFF, 4'hF, 1'b0, data, error);
      check(error, $sformatf("write to hole 0x%04h gets PSLVERR", holes[index]));
      apb_access(1'b0, holes[index], '0, 4'h0, 1'b0, data, error);
      check(error && data == '0, $sformatf("read of hole 0x%04h gets PSLVERR and 0", holes[index]));
    end

    // Unaligned addresses reach the word
    write_register(16'h0042, 32'h1234_5678);
    expect_register(16'h0040, 32'h1234_5678, "paddr[1:0] ignored");

    // Registers unchanged by the rejected writes
    expect_register(CLASS_SHARE, share, "CLASS_SHARE unchanged by hole writes");

    // Small build: hosts 0 and 1 only
    $display("[%0d] test: small build decode", cycle);
    apb_access(1'b0, 16'h0000, '0, 4'h0, 1'b1, data, error);
    check(!error && data == 32'h0000_0112, $sformatf("small BUILD reads 0x%08h", data));
    apb_access(1'b1, 16'h1108, 32'h33, 4'hF, 1'b1, data, error);
    check(!error, "small host 1 weight write");
    apb_access(1'b0, 16'h1108, '0, 4'h0, 1'b1, data, error);
    check(!error && data == 32'h33, "small host 1 weight reads back");
    check(regs_small.host[1].weight == 8'h33, "small host 1 weight reaches the units");
    check(!irq_small, "small build irq low with nothing masked in");
    apb_access(1'b0, 16'h1208, '0, 4'h0, 1'b1, data, error);
    check(error && data == '0, "small host 2 config is unmapped");
    apb_access(1'b1, 16'h1708, 32'h1, 4'hF, 1'b1, data, error);
    check(error, "small host 7 config write is unmapped");
    apb_access(1'b0, 16'h0210, '0, 4'h0, 1'b1, data, error);
    check(!error, "small host 1 status is mapped");
    apb_access(1'b0, 16'h0220, '0, 4'h0, 1'b1, data, error);
    check(error, "small host 2 status is unmapped");
    apb_access(1'b0, 16'h11BC, '0, 4'h0, 1'b1, data, error);
    check(!error, "small host 1 extent 7 is mapped");
    apb_access(1'b0, 16'h0310, '0, 4'h0, 1'b1, data, error);
    check(!error && data == 32'd4, $sformatf("small HOST_THRESHOLD[1] reads %0d", data));
    apb_access(1'b0, 16'h0320, '0, 4'h0, 1'b1, data, error);
    check(error && data == '0, "small HOST_THRESHOLD[2] is unmapped");
    apb_access(1'b0, 16'h047C, '0, 4'h0, 1'b1, data, error);
    check(!error && data == 32'h10F, $sformatf("small HIST[1][15] reads 0x%0h", data));
    apb_access(1'b0, 16'h0480, '0, 4'h0, 1'b1, data, error);
    check(error && data == '0, "small HIST[2][0] is unmapped");
    apb_access(1'b1, 16'h05FC, 32'h1, 4'hF, 1'b1, data, error);
    check(error, "small HIST[7][15] write is unmapped");
  endtask

  task automatic test_status_inputs();
    $display("[%0d] test: status counters", cycle);
    @(negedge clk);
    epoch_current = 2'd3;
    free_near = 30'h2ABC_DEF1;
    free_far = 30'h1234_5678;
    dfq_count = 30'h0000_0777;
    expect_register(EPOCH, 32'd3, "EPOCH");
    expect_register(FREE_NEAR, 32'h2ABC_DEF1, "FREE_NEAR");
    expect_register(FREE_FAR, 32'h1234_5678, "FREE_FAR");
    expect_register(DFQ_COUNT, 32'h0000_0777, "DFQ_COUNT");
    @(negedge clk);
    epoch_current = '0;
    free_near = '0;
    free_far = '0;
    dfq_count = '0;
  endtask

  task automatic test_policy_registers();
    logic [31:0] data;
    logic [31:0] expected;
    longint unsigned model_drops;
    $display("[%0d] test: POLICY_CTRL drives the policy enables", cycle);
    write_register(POLICY_CTRL, 32'hFFFF_FFFE);
    expect_register(POLICY_CTRL, 32'h2, "POLICY_CTRL keeps PROMOTE and SWAP");
    check(!regs.promote_enable && regs.swap_enable, "SWAP alone reaches the units");
    write_register(POLICY_CTRL, 32'h1);
    check(regs.promote_enable && !regs.swap_enable, "PROMOTE alone reaches the units");
    begin
      logic [31:0] unused;
      bit error;
      apb_access(1'b1, POLICY_CTRL, 32'h2, 4'hE, 1'b0, unused, error);
      check(!error, "POLICY_CTRL write without lane 0");
      expect_register(POLICY_CTRL, 32'h1, "POLICY_CTRL ignores a write without lane 0");
    end
    write_register(POLICY_CTRL, 32'h0);

    $display("[%0d] test: histogram window shows the tracker's finished epoch", cycle);
    for (int host = 0; host < 8; host++) begin
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        u_tracker.counting[host][bin] = 16'($urandom);
      end
    end
    expect_register(HIST + 16'h0104, 32'h0, "HIST before the advance");
    @(negedge clk);
    epoch_advance = 1'b1;
    @(negedge clk);
    epoch_advance = 1'b0;
    repeat (32) @(posedge clk);
    for (int step = 0; step < 24; step++) begin
      int unsigned host;
      int unsigned bin;
      host = $urandom_range(0, 7);
      bin = $urandom_range(0, 15);
      expected = 32'(u_tracker.counting[host][bin]);
      expect_register(HIST + 16'(64 * host + 4 * bin), expected, $sformatf(
                      "HIST[%0d][%0d]", host, bin));
    end
    write_register(HIST + 16'h0104, 32'hFFFF_FFFF);
    expect_register(HIST + 16'h0104, 32'(u_tracker.counting[4][1]), "HIST ignores writes");

    // No hot candidates are valid, so every host finds bin 16 unless a bin is 0
    for (int host = 0; host < 8; host++) begin
      int unsigned first_zero;
      first_zero = 16;
      for (int bin = GX_HIST_BINS - 1; bin >= 0; bin--) begin
        if (u_tracker.counting[host][bin] == '0) begin
          first_zero = bin;
        end
      end
      expect_register(HOST_THRESHOLD + 16'(16 * host), 32'(first_zero), $sformatf(
                      "HOST_THRESHOLD[%0d] with no headroom", host));
    end
    write_register(HOST_THRESHOLD, 32'h3);
    check(host_threshold[0] != 5'd3 || u_tracker.counting[0][3] == 0,
          "HOST_THRESHOLD ignores writes");

    $display("[%0d] test: SAMPLE_DROPS counts, clears on read and saturates", cycle);
    model_drops = 0;
    read_register(SAMPLE_DROPS, data);
    fork
      for (int step = 0; step < 300; step++) begin
        @(negedge clk);
        u_tracker.drops = 3'($urandom);
        model_drops += longint'(u_tracker.drops);
      end
      repeat (20) begin
        read_register(POLICY_CTRL, data);
        write_register(POLICY_CTRL, 32'h0);
      end
    join
    @(negedge clk);
    u_tracker.drops = 3'd0;
    expect_register(SAMPLE_DROPS, 32'(model_drops), "SAMPLE_DROPS total across other accesses");
    expect_register(SAMPLE_DROPS, 32'h0, "SAMPLE_DROPS cleared by the read");

    // Reads while drops arrive every cycle lose none of them
    model_drops = 0;
    fork
      begin
        for (int step = 0; step < 200; step++) begin
          @(negedge clk);
          u_tracker.drops = 3'($urandom_range(1, 7));
          model_drops += longint'(u_tracker.drops);
        end
        @(negedge clk);
        u_tracker.drops = 3'd0;
      end
      begin
        longint unsigned sum;
        sum = 0;
        repeat (12) begin
          read_register(SAMPLE_DROPS, data);
          sum += longint'(data);
          repeat (9) @(posedge clk);
        end
        wait (u_tracker.drops == 3'd0);
        repeat (2) @(posedge clk);
        read_register(SAMPLE_DROPS, data);
        sum += longint'(data);
        check(sum == model_drops, $sformatf(
              "SAMPLE_DROPS reads sum to %0d, model %0d", sum, model_drops));
      end
    join

    write_register(SAMPLE_DROPS, 32'h1234);
    expect_register(SAMPLE_DROPS, 32'h0, "SAMPLE_DROPS ignores writes");

    // Saturation at 2^32 - 1 is out of reach by counting, so the small
    // build's instance has an 8-bit count that saturates at 255.
    begin
      bit error;
      for (int step = 0; step < 40; step++) begin
        @(negedge clk);
        small_drops = 3'd7;
      end
      @(negedge clk);
      small_drops = 3'd0;
      apb_access(1'b0, SAMPLE_DROPS, '0, 4'h0, 1'b1, data, error);
      check(!error && data == 32'd255, $sformatf("narrow SAMPLE_DROPS saturates at 255 (%0d)", data
            ));
      apb_access(1'b0, SAMPLE_DROPS, '0, 4'h0, 1'b1, data, error);
      check(!error && data == 32'd0, "narrow SAMPLE_DROPS cleared after saturation");
      for (int step = 0; step < 30; step++) begin
        @(negedge clk);
        small_drops = 3'd7;
      end
      @(negedge clk);
      small_drops = 3'd0;
      apb_access(1'b0, SAMPLE_DROPS, '0, 4'h0, 1'b1, data, error);
      check(!error && data == 32'd210, $sformatf("narrow SAMPLE_DROPS counts 210 (%0d)", data));
    end
  endtask

  task automatic test_fault_log();
    gx_fault_t value;
    bit valid;
    logic [31:0] data;
    longint unsigned lost_read;
    $display("[%0d] test: fault log order from one source", cycle);
    for (int step = 0; step < 6; step++) begin
      @(negedge clk);
      fault_valid[1] = 1'b1;
      fault[1] = random_fault(1);
    end
    @(negedge clk);
    fault_valid = '0;
    repeat (4) @(posedge clk);
    read_register(QUEUE_STATUS, data);
    check(data[23:16] == 8'd6, $sformatf("FAULT_COUNT reads %0d, expected 6", data[23:16]));
    drain_fault_log("one source");
    expect_register(FAULT_LOST, 32'd0, "nothing lost from one source");

    $display("[%0d] test: fault log round robin across sources", cycle);
    for (int step = 0; step < 5; step++) begin
      @(negedge clk);
      for (int source = 0; source < N_FAULT; source++) begin
        fault_valid[source] = ($urandom_range(0, 99) < 70);
        fault[source] = random_fault(source);
      end
    end
    @(negedge clk);
    fault_valid = '0;
    repeat (8) @(posedge clk);
    drain_fault_log("round robin");
    check_fault_lost();

    $display("[%0d] test: fault log overflow", cycle);
    for (int step = 0; step < 60; step++) begin
      @(negedge clk);
      for (int source = 0; source < N_FAULT; source++) begin
        fault_valid[source] = 1'b1;
        fault[source] = random_fault(source);
      end
    end
    @(negedge clk);
    fault_valid = '0;
    repeat (4) @(posedge clk);
    read_register(QUEUE_STATUS, data);
    check(data[23:16] == 8'(LOG_DEPTH), $sformatf("log full at %0d entries", data[23:16]));
    check(model_lost > 0, "overflow loses faults");
    check_fault_lost();
    expect_register(FAULT_LOST, 32'd0, "FAULT_LOST cleared by the read");
    drain_fault_log("overflow");

    $display("[%0d] test: lost count across reads in mid-loss", cycle);
    fork
      begin
        for (int step = 0; step < 300; step++) begin
          @(negedge clk);
          for (int source = 0; source < N_FAULT; source++) begin
            fault_valid[source] = 1'b1;
            fault[source] = random_fault(source);
          end
        end
        @(negedge clk);
        fault_valid = '0;
      end
      begin
        lost_read = 0;
        repeat (20) begin
          read_register(FAULT_LOST, data);
          lost_read += longint'(data);
          repeat (7) @(posedge clk);
        end
      end
    join
    repeat (6) @(posedge clk);
    read_register(FAULT_LOST, data);
    lost_read += longint'(data);
    check(lost_read == model_lost, $sformatf(
          "reads of FAULT_LOST sum to %0d, model %0d", lost_read, model_lost));
    model_lost = 0;
    drain_fault_log("mid-loss");

    $display("[%0d] test: faults dropped by several units in one cycle", cycle);
    for (int step = 0; step < 40; step++) begin
      @(negedge clk);
      fault_dropped = (step % 8 == 0) ? '1 : N_DROPPED'($urandom);
      for (int source = 0; source < N_FAULT; source++) begin
        fault_valid[source] = ($urandom_range(0, 99) < 80);
        fault[source] = random_fault(source);
      end
    end
    @(negedge clk);
    fault_dropped = '0;
    fault_valid   = '0;
    repeat (6) @(posedge clk);
    check(model_lost > 40, "the case drops faults");
    check_fault_lost();
    expect_register(FAULT_LOST, 32'd0, "FAULT_LOST cleared after the drops");
    drain_fault_log("several drops");

    $display("[%0d] test: FAULT_LOST saturates", cycle);
    for (int step = 0; step < 16_500; step++) begin
      @(negedge clk);
      fault_valid = '1;
    end
    @(negedge clk);
    fault_valid = '0;
    repeat (6) @(posedge clk);
    check(model_lost > 65_535, "more than 65,535 faults lost");
    expect_register(FAULT_LOST, 32'd65_535, "FAULT_LOST saturated");
    expect_register(FAULT_LOST, 32'd0, "FAULT_LOST cleared after saturation");
    model_lost = 0;
    drain_fault_log("saturation");

    read_fault(value, valid);
    check(!valid, "fault log empty at the end");
  endtask

  task automatic test_interrupts();
    logic [31:0] status;
    logic [31:0] mask;
    gx_fault_t value;
    $display("[%0d] test: interrupt set, mask and clear", cycle);
    write_register(INT_STATUS, 32'h1F);
    expect_register(INT_STATUS, 32'h0, "no causes at start");

    // Fault log cause follows the log
    value = random_fault(2);
    value.code = GX_FAULT_HOST_MEM;
    pulse_fault(2, value);
    repeat (3) @(posedge clk);
    expect_register(INT_STATUS, INT_FAULT, "fault cause set");
    check(!irq, "irq low while masked");
    write_register(INT_MASK, INT_FAULT);
    read_register(INT_STATUS, status);
    read_register(INT_MASK, mask);
    check(irq == |(status & mask), "irq is the OR of masked causes");
    check(irq, "irq high with the fault cause unmasked");
    write_register(INT_STATUS, INT_FAULT);
    expect_register(INT_STATUS, INT_FAULT, "fault cause stays while the log holds an entry");
    drain_fault_log("interrupt");
    write_register(INT_STATUS, INT_FAULT);
    expect_register(INT_STATUS, 32'h0, "fault cause cleared after the log is empty");
    check(!irq, "irq low after the clear");

    // Credit stall cause comes with its fault
    value = random_fault(0);
    value.code = GX_FAULT_CREDIT_STALL;
    pulse_fault(0, value);
    repeat (3) @(posedge clk);
    expect_register(INT_STATUS, INT_FAULT | INT_CREDIT_STALL, "credit stall cause");
    write_register(INT_MASK, INT_CREDIT_STALL);
    check(irq, "irq on credit stall");
    drain_fault_log("credit stall");
    write_register(INT_STATUS, INT_FAULT | INT_CREDIT_STALL);
    expect_register(INT_STATUS, 32'h0, "credit stall cause cleared");
    check(!irq, "irq low after clearing credit stall");

    // Strobe of a W1C write
    value = random_fault(1);
    value.code = GX_FAULT_CREDIT_STALL;
    pulse_fault(1, value);
    repeat (3) @(posedge clk);
    drain_fault_log("credit stall strobe");
    begin
      logic [31:0] unused;
      bit error;
      apb_access(1'b1, INT_STATUS, 32'h1F, 4'h2, 1'b0, unused, error);
      expect_register(INT_STATUS, INT_FAULT | INT_CREDIT_STALL,
                      "W1C with lane 0 disabled clears nothing");
      write_register(INT_STATUS, INT_FAULT | INT_CREDIT_STALL);
      expect_register(INT_STATUS, 32'h0, "W1C with lane 0 clears");
    end

    // Completion cause follows the completion queue
    begin
      logic [7:0] id;
      send_command(OP_QUOTA, '0, 1'b0, 3'd6, '0, '0, 16'd4, id);
      repeat (30) @(posedge clk);
      expect_register(INT_STATUS, INT_CPL, "completion cause set");
      write_register(INT_MASK, INT_CPL | INT_FATAL);
      check(irq, "irq on a completion");
      write_register(INT_STATUS, INT_CPL);
      expect_register(INT_STATUS, INT_CPL, "completion cause stays while the queue holds one");
      wait_completion(id, OP_QUOTA, ST_DONE, "quota for the completion cause");
      write_register(INT_STATUS, INT_CPL);
      expect_register(INT_STATUS, 32'h0, "completion cause cleared");
      check(!irq, "irq low after the completion is read");
      expect_register(16'h026C, 32'd4, "HOST_BUDGET_LEFT[6]");
    end
    write_register(INT_MASK, 32'h0);
  endtask

  task automatic test_table_init();
    logic [31:0] data;
    gx_fault_t value;
    bit valid;
    int unsigned starts;
    $display("[%0d] test: table-init refused for a pool above the far frames", cycle);
    write_register(POOL_PAGES, 32'd5000);
    write_register(FAR_FRAMES, 32'd4999);
    starts = init_starts;
    model_refuse_fault = '0;
    model_refuse_fault.code = GX_FAULT_TABLE_INIT;
    model_refuse_fault.info = 44'd5000;
    model_expect_refuse = 1'b1;
    write_register(CTRL, 32'h2);
    repeat (4) @(posedge clk);
    check(init_starts == starts, "refused table-init starts nothing");
    expect_register(STATUS, STATUS_INIT_REFUSED, "INIT_REFUSED set");
    read_fault(value, valid);
    check(valid && value.code == GX_FAULT_TABLE_INIT && value.info == 44'd5000, $sformatf(
          "TABLE_INIT fault with info 5000 (code %0d info %0d)", value.code, value.info));
    if (model_popped.size() > 0) begin
      void'(model_popped.pop_front());
    end

    $display("[%0d] test: table-init refused above 2^29 pages", cycle);
    write_register(POOL_PAGES, 32'h2000_0001);
    write_register(FAR_FRAMES, 32'h3FFF_FFFF);
    model_refuse_fault.info = 44'h2000_0001;
    write_register(CTRL, 32'h2);
    repeat (4) @(posedge clk);
    check(init_starts == starts, "oversize table-init starts nothing");
    expect_register(STATUS, STATUS_INIT_REFUSED, "INIT_REFUSED for 2^29 + 1 pages");
    drain_fault_log("oversize pool");
    model_expect_refuse = 1'b0;

    $display("[%0d] test: table-init runs", cycle);
    write_register(POOL_PAGES, 32'h2000_0000);
    write_register(FAR_FRAMES, 32'h2000_0000);
    write_register(INT_STATUS, 32'h1F);
    init_delay = 40;
    write_register(CTRL, 32'h2);
    expect_register(STATUS, STATUS_INIT_BUSY, "INIT_BUSY during table-init");
    write_register(CTRL, 32'h2);
    repeat (60) @(posedge clk);
    check(init_starts == starts + 1, "one init_start for two writes while busy");
    expect_register(STATUS, STATUS_INIT_DONE, "INIT_DONE after table-init");
    read_register(INT_STATUS, data);
    check(data == INT_INIT_DONE, $sformatf("INIT_DONE cause (INT_STATUS 0x%0h)", data));
    write_register(INT_STATUS, INT_INIT_DONE);
    expect_register(INT_STATUS, 32'h0, "INIT_DONE cause cleared");
    expect_register(CTRL, 32'h0, "TABLE_INIT reads 0");
    write_register(POOL_PAGES, 32'd0);
    write_register(FAR_FRAMES, 32'd0);
  endtask

  // Pool ranges: host h owns pages [1024 h, 1024 h + 1024)
  task automatic setup_pools();
    for (int host = 0; host < 8; host++) begin
      write_register(16'h1000 + 16'(256 * host), 32'(1024 * host));
      write_register(16'h1004 + 16'(256 * host), 32'd1024);
    end
    write_register(NEAR_FRAMES, 32'd100);
    @(negedge clk);
    free_near = 30'd100;
  endtask

  task automatic test_commands();
    logic [ 7:0] id;
    logic [ 7:0] second_id;
    logic [31:0] data;
    $display("[%0d] test: QUOTA statuses", cycle);
    setup_pools();
    run_quota(3'd0, 30'd5, 30'd4, 16'd9, ST_BELOW_RESERVE, "cap below reserve");
    run_quota(3'd0, 30'd2, 30'd101, 16'd9, ST_INFEASIBLE, "cap above near frames");
    run_quota(3'd1, 30'd60, 30'd60, 16'd1, ST_DONE, "host 1 reserves 60");
    run_quota(3'd2, 30'd41, 30'd41, 16'd1, ST_INFEASIBLE, "reservations over near frames");
    run_quota(3'd2, 30'd40, 30'd40, 16'd1, ST_DONE, "reservations reach near frames");
    run_quota(3'd1, 30'd61, 30'd70, 16'd1, ST_INFEASIBLE, "own raise over near frames");
    run_quota(3'd1, 30'd50, 30'd70, 16'd1, ST_DONE, "host 1 lowers to 50");
    run_quota(3'd2, 30'd0, 30'd0, 16'd0, ST_DONE, "host 2 releases");
    run_quota(3'd0, 30'd2, 30'd2, 16'd77, ST_DONE, "host 0 quota");
    expect_register(16'h0204, 32'd2, "HOST_RESERVATION[0]");
    expect_register(16'h0208, 32'd2, "HOST_CAP[0]");
    expect_register(16'h020C, 32'd77, "HOST_BUDGET_LEFT[0]");
    expect_register(16'h0214, 32'd50, "HOST_RESERVATION[1]");
    expect_register(16'h0218, 32'd70, "HOST_CAP[1]");

    $display("[%0d] test: commands without ENABLE", cycle);
    run_command(OP_PIN, 29'd10, GX_TIER_FAR, ST_BUSY, "pin while disabled");
    run_command(OP_DEMOTE, 29'd10, GX_TIER_FAR, ST_BUSY, "demote while disabled");
    check(accepted.size() == 0, "no request while disabled");
    write_register(CTRL, 32'h1);

    $display("[%0d] test: PIN, UNPIN and unknown pages", cycle);
    run_command(OP_PIN, 29'd9000, GX_TIER_FAR, ST_UNKNOWN_PAGE, "pin outside every pool");
    run_command(OP_DEMOTE, 29'd9000, GX_TIER_FAR, ST_UNKNOWN_PAGE, "demote outside every pool");
    run_command(OP_UNPIN, 29'd10, GX_TIER_FAR, ST_UNKNOWN_PAGE, "unpin of an unpinned page");
    send_command(OP_PIN, 29'd10, GX_TIER_FAR, 3'd0, '0, '0, '0, id);
    expect_request(GX_MREQ_PIN, 3'd0, 29'd10, GX_TIER_FAR, "pin far");
    expect_no_completion("pin far in flight");
    finish_migration(29'd10, GX_MDONE_IN_PLACE);
    wait_completion(id, OP_PIN, ST_DONE, "pin far in place");
    run_command(OP_PIN, 29'd10, GX_TIER_NEAR, ST_PINNED, "pin of a pinned page");
    run_command(OP_DEMOTE, 29'd10, GX_TIER_FAR, ST_PINNED, "demote of a pinned page");
    run_command(OP_UNPIN, 29'd10, GX_TIER_FAR, ST_DONE, "unpin");
    run_command(OP_UNPIN, 29'd10, GX_TIER_FAR, ST_UNKNOWN_PAGE, "second unpin");
    check(accepted.size() == 0, "no request for refused commands");

    $display("[%0d] test: pins to near against the cap", cycle);
    send_command(OP_PIN, 29'd11, GX_TIER_NEAR, 3'd0, '0, '0, '0, id);
    expect_request(GX_MREQ_PIN, 3'd0, 29'd11, GX_TIER_NEAR, "pin near 11");
    send_command(OP_PIN, 29'd12, GX_TIER_NEAR, 3'd0, '0, '0, '0, second_id);
    expect_request(GX_MREQ_PIN, 3'd0, 29'd12, GX_TIER_NEAR, "pin near 12");
    run_command(OP_PIN, 29'd13, GX_TIER_NEAR, ST_INFEASIBLE, "moves in flight count against cap");
    finish_migration(29'd12, GX_MDONE_COMMITTED);
    wait_completion(second_id, OP_PIN, ST_DONE, "pin near 12 committed");
    finish_migration(29'd11, GX_MDONE_COMMITTED);
    wait_completion(id, OP_PIN, ST_DONE, "pin near 11 committed");
    expect_register(16'h0200, 32'd2, "HOST_NEAR_OCCUPANCY[0] after two commits");
    run_command(OP_PIN, 29'd13, GX_TIER_NEAR, ST_INFEASIBLE, "pin near at the cap");

    $display("[%0d] test: pool headroom held back for other reservations", cycle);
    run_quota(3'd0, 30'd2, 30'd40, 16'd0, ST_DONE, "host 0 cap 40");
    @(negedge clk);
    free_near = 30'd50;
    run_command(OP_PIN, 29'd14, GX_TIER_NEAR, ST_INFEASIBLE, "host 1 shortfall takes all frames");
    @(negedge clk);
    free_near = 30'd51;
    send_command(OP_PIN, 29'd14, GX_TIER_NEAR, 3'd0, '0, '0, '0, id);
    expect_request(GX_MREQ_PIN, 3'd0, 29'd14, GX_TIER_NEAR, "one frame beyond the shortfall");
    finish_migration(29'd14, GX_MDONE_ABORTED);
    wait_completion(id, OP_PIN, ST_FAILED, "aborted pin fails");
    run_command(OP_UNPIN, 29'd14, GX_TIER_FAR, ST_UNKNOWN_PAGE, "failed pin leaves no pin");
    expect_register(16'h0200, 32'd2, "occupancy unchanged by an abort");

    // Host 1 covers its reservation with a move in flight
    send_command(OP_PIN, 29'd1024, GX_TIER_NEAR, 3'd0, '0, '0, '0, second_id);
    expect_request(GX_MREQ_PIN, 3'd1, 29'd1024, GX_TIER_NEAR, "host 1 pin near");
    @(negedge clk);
    free_near = 30'd50;
    send_command(OP_PIN, 29'd14, GX_TIER_NEAR, 3'd0, '0, '0, '0, id);
    expect_request(GX_MREQ_PIN, 3'd0, 29'd14, GX_TIER_NEAR, "shortfall shrinks by the move");
    finish_migration(29'd14, GX_MDONE_REFUSED);
    wait_completion(id, OP_PIN, ST_FAILED, "refused pin fails");
    finish_migration(29'd1024, GX_MDONE_COMMITTED);
    wait_completion(second_id, OP_PIN, ST_DONE, "host 1 pin committed");
    expect_register(16'h0210, 32'd1, "HOST_NEAR_OCCUPANCY[1]");
    run_command(OP_UNPIN, 29'd1024, GX_TIER_FAR, ST_DONE, "unpin host 1 page");

    // A migration end lands just before a decision
    // Host 1 still misses 49 frames of its reservation. Its move to near in
    // flight covers one more, and the abort of that move takes it back, so the
    // pin of host 0, decided a few cycles after the abort, must see no room.
    $display("[%0d] test: decision right after a migration end", cycle);
    @(negedge clk);
    free_near = 30'd49;
    send_command(OP_PIN, 29'd1025, GX_TIER_NEAR, 3'd0, '0, '0, '0, second_id);
    expect_request(GX_MREQ_PIN, 3'd1, 29'd1025, GX_TIER_NEAR, "host 1 pin near again");
    write_register(CMD_PAGE, 32'd15);
    write_register(CMD_TARGET, 32'h0);
    id = 8'(next_id);
    next_id++;
    fork
      write_register(CMD, {16'd0, id, 5'd0, OP_PIN});
      begin
        @(negedge clk);
        finish_migration(29'd1025, GX_MDONE_ABORTED);
      end
    join
    wait_completion(second_id, OP_PIN, ST_FAILED, "host 1 pin aborted");
    wait_completion(id, OP_PIN, ST_INFEASIBLE, "pin decided after the abort");
    check(accepted.size() == 0, "no request after the abort");
    @(negedge clk);
    free_near = 30'd100;

    $display("[%0d] test: DEMOTE statuses", cycle);
    run_command(OP_DEMOTE, 29'd11, GX_TIER_FAR, ST_PINNED, "demote pinned 11");
    run_command(OP_UNPIN, 29'd11, GX_TIER_FAR, ST_DONE, "unpin 11");
    run_command(OP_UNPIN, 29'd12, GX_TIER_FAR, ST_DONE, "unpin 12");
    run_command(OP_DEMOTE, 29'd11, GX_TIER_FAR, ST_BELOW_RESERVE, "O - 1 < R");
    run_quota(3'd0, 30'd1, 30'd40, 16'd0, ST_DONE, "host 0 reserve 1");
    send_command(OP_DEMOTE, 29'd11, GX_TIER_FAR, 3'd0, '0, '0, '0, id);
    expect_request(GX_MREQ_DEMOTE, 3'd0, 29'd11, GX_TIER_FAR, "demote 11");
    run_command(OP_DEMOTE, 29'd11, GX_TIER_FAR, ST_BUSY, "demote of a page in flight");
    run_command(OP_DEMOTE, 29'd12, GX_TIER_FAR, ST_BELOW_RESERVE, "demotes in flight count");
    finish_migration(29'd11, GX_MDONE_COMMITTED);
    wait_completion(id, OP_DEMOTE, ST_DONE, "demote committed");
    expect_register(16'h0200, 32'd1, "occupancy after a demote");
    run_quota(3'd0, 30'd0, 30'd40, 16'd0, ST_DONE, "host 0 reserve 0");
    send_command(OP_DEMOTE, 29'd12, GX_TIER_FAR, 3'd0, '0, '0, '0, id);
    expect_request(GX_MREQ_DEMOTE, 3'd0, 29'd12, GX_TIER_FAR, "demote 12");
    finish_migration(29'd12, GX_MDONE_ABORTED);
    wait_completion(id, OP_DEMOTE, ST_FAILED, "aborted demote");
    send_command(OP_DEMOTE, 29'd12, GX_TIER_FAR, 3'd0, '0, '0, '0, id);
    expect_request(GX_MREQ_DEMOTE, 3'd0, 29'd12, GX_TIER_FAR, "demote 12 again");
    finish_migration(29'd12, GX_MDONE_REFUSED);
    wait_completion(id, OP_DEMOTE, ST_FAILED, "refused demote");
    send_command(OP_DEMOTE, 29'd12, GX_TIER_FAR, 3'd0, '0, '0, '0, id);
    expect_request(GX_MREQ_DEMOTE, 3'd0, 29'd12, GX_TIER_FAR, "demote 12 third");
    finish_migration(29'd12, GX_MDONE_IN_PLACE);
    wait_completion(id, OP_DEMOTE, ST_DONE, "demote in place");
    expect_register(16'h0200, 32'd1, "in place leaves occupancy");
    send_command(OP_DEMOTE, 29'd12, GX_TIER_FAR, 3'd0, '0, '0, '0, id);
    expect_request(GX_MREQ_DEMOTE, 3'd0, 29'd12, GX_TIER_FAR, "demote 12 commit");
    finish_migration(29'd12, GX_MDONE_COMMITTED);
    wait_completion(id, OP_DEMOTE, ST_DONE, "demote committed to zero");
    expect_register(16'h0200, 32'd0, "occupancy back to zero");

    $display("[%0d] test: quota cut below occupancy", cycle);
    send_command(OP_PIN, 29'd20, GX_TIER_NEAR, 3'd0, '0, '0, '0, id);
    expect_request(GX_MREQ_PIN, 3'd0, 29'd20, GX_TIER_NEAR, "pin near 20");
    finish_migration(29'd20, GX_MDONE_COMMITTED);
    wait_completion(id, OP_PIN, ST_DONE, "pin near 20");
    run_quota(3'd0, 30'd0, 30'd0, 16'd3, ST_DONE, "cap cut to zero below occupancy");
    expect_register(16'h0208, 32'd0, "cap after the cut");
    expect_register(16'h0200, 32'd1, "occupancy kept after the cut");
    run_command(OP_PIN, 29'd21, GX_TIER_NEAR, ST_INFEASIBLE, "no headroom over the cap");
    run_command(OP_UNPIN, 29'd20, GX_TIER_FAR, ST_DONE, "unpin 20");
    run_quota(3'd0, 30'd0, 30'd40, 16'd3, ST_DONE, "host 0 cap 40 again");

    $display("[%0d] test: fatal blocks requests", cycle);
    write_register(INT_STATUS, 32'h1F);
    @(negedge clk);
    fatal_set = 2'b10;
    @(negedge clk);
    fatal_set = '0;
    expect_register(STATUS, STATUS_FATAL | STATUS_INIT_DONE, "STATUS.FATAL");
    read_register(INT_STATUS, data);
    check(data == INT_FATAL, $sformatf("fatal cause (INT_STATUS 0x%0h)", data));
    write_register(INT_STATUS, INT_FATAL);
    expect_register(INT_STATUS, 32'h0, "fatal cause cleared once");
    expect_register(STATUS, STATUS_FATAL | STATUS_INIT_DONE, "STATUS.FATAL stays");
    run_command(OP_PIN, 29'd30, GX_TIER_FAR, ST_BUSY, "pin while fatal");
    run_command(OP_DEMOTE, 29'd20, GX_TIER_FAR, ST_BUSY, "demote while fatal");
    run_command(OP_UNPIN, 29'd30, GX_TIER_FAR, ST_UNKNOWN_PAGE, "unpin works while fatal");
    check(accepted.size() == 0, "no request while fatal");
  endtask

  task automatic test_races();
    logic [7:0] demote_id;
    logic [7:0] pin_id;
    logic [7:0] unpin_id;
    logic [GX_POOL_PAGE_W-1:0] page;
    page = 29'd3100;

    // Requested: the engine holds mreq_ready low
    $display("[%0d] test: pin racing a requested migration", cycle);
    write_register(CTRL, 32'h1);
    run_quota(3'd3, 30'd0, 30'd10, 16'd0, ST_DONE, "host 3 quota");
    send_command(OP_PIN, page, GX_TIER_NEAR, 3'd0, '0, '0, '0, pin_id);
    expect_request(GX_MREQ_PIN, 3'd3, page, GX_TIER_NEAR, "pin near for the race");
    finish_migration(page, GX_MDONE_COMMITTED);
    wait_completion(pin_id, OP_PIN, ST_DONE, "pinned near");
    run_command(OP_UNPIN, page, GX_TIER_FAR, ST_DONE, "unpin before the race");
    @(negedge clk);
    stub_ready = 1'b0;
    send_command(OP_DEMOTE, page, GX_TIER_FAR, 3'd0, '0, '0, '0, demote_id);
    send_command(OP_PIN, page, GX_TIER_NEAR, 3'd0, '0, '0, '0, pin_id);
    repeat (40) @(posedge clk);
    check(mreq_valid && mreq.page == page && mreq.reason == GX_MREQ_DEMOTE,
          "demote request waits for the engine");
    expect_no_completion("demote and pin wait");
    @(negedge clk);
    stub_ready = 1'b1;
    expect_request(GX_MREQ_DEMOTE, 3'd3, page, GX_TIER_FAR, "demote accepted");
    repeat (40) @(posedge clk);
    check(accepted.size() == 0, "pin sends nothing while the demote runs");
    expect_no_completion("pin waits for the demote");
    finish_migration(page, GX_MDONE_COMMITTED);
    wait_completion(demote_id, OP_DEMOTE, ST_DONE, "demote done first");
    expect_request(GX_MREQ_PIN, 3'd3, page, GX_TIER_NEAR, "pin after the demote ends");
    finish_migration(page, GX_MDONE_COMMITTED);
    wait_completion(pin_id, OP_PIN, ST_DONE, "pin done after the demote");
    expect_register(16'h0230, 32'd1, "HOST_NEAR_OCCUPANCY[3] after the race");

    // Running: accepted, no end yet
    $display("[%0d] test: pin racing a running migration", cycle);
    run_command(OP_UNPIN, page, GX_TIER_FAR, ST_DONE, "unpin for the second race");
    send_command(OP_DEMOTE, page, GX_TIER_FAR, 3'd0, '0, '0, '0, demote_id);
    expect_request(GX_MREQ_DEMOTE, 3'd3, page, GX_TIER_FAR, "demote running");
    send_command(OP_PIN, page, GX_TIER_FAR, 3'd0, '0, '0, '0, pin_id);
    repeat (40) @(posedge clk);
    check(accepted.size() == 0, "pin waits on the running demote");
    finish_migration(page, GX_MDONE_ABORTED);
    wait_completion(demote_id, OP_DEMOTE, ST_FAILED, "running demote aborted");
    expect_request(GX_MREQ_PIN, 3'd3, page, GX_TIER_FAR, "pin far after the abort");

    // Unpin racing the running pin
    $display("[%0d] test: unpin racing a running pin", cycle);
    send_command(OP_UNPIN, page, GX_TIER_FAR, 3'd0, '0, '0, '0, unpin_id);
    repeat (30) @(posedge clk);
    expect_no_completion("unpin waits for the pin");
    finish_migration(page, GX_MDONE_COMMITTED);
    wait_completion(pin_id, OP_PIN, ST_DONE, "pin far committed");
    wait_completion(unpin_id, OP_UNPIN, ST_DONE, "unpin after the pin");
    expect_register(16'h0230, 32'd0, "HOST_NEAR_OCCUPANCY[3] after pin far");
  endtask

  task automatic test_pin_full();
    logic [7:0] id;
    $display("[%0d] test: pin table full", cycle);
    write_register(POOL_PAGES, 32'd8192);
    write_register(FAR_FRAMES, 32'd8192);
    init_delay = 10;
    write_register(CTRL, 32'h3);
    repeat (20) @(posedge clk);
    expect_register(STATUS, STATUS_INIT_DONE, "table-init before the pins");
    @(negedge clk);
    stub_auto = 1'b1;
    stub_auto_status = GX_MDONE_IN_PLACE;
    stub_auto_delay = 3;
    for (int pin = 0; pin < PIN_ENTRIES; pin++) begin
      run_command(OP_PIN, 29'(2048 + pin), GX_TIER_FAR, ST_DONE, $sformatf("pin %0d", pin));
    end
    accepted.delete();
    run_command(OP_PIN, 29'd2200, GX_TIER_FAR, ST_PIN_FULL, "pin into a full table");
    run_command(OP_PIN, 29'd2048, GX_TIER_FAR, ST_PINNED, "pinned beats full");
    run_command(OP_UNPIN, 29'd2050, GX_TIER_FAR, ST_DONE, "free one pin");
    run_command(OP_PIN, 29'd2200, GX_TIER_FAR, ST_DONE, "pin after a free");
    accepted.delete();
    run_command(OP_UNPIN, 29'd2051, GX_TIER_FAR, ST_DONE, "free another pin");
    run_quota(3'd4, 30'd0, 30'd5, 16'd0, ST_DONE, "host 4 quota");
    @(negedge clk);
    stub_auto_status = GX_MDONE_COMMITTED;
    run_command(OP_PIN, 29'd4100, GX_TIER_NEAR, ST_DONE, "pin near on host 4");
    accepted.delete();
    expect_register(16'h0240, 32'd1, "HOST_NEAR_OCCUPANCY[4] before table-init");

    $display("[%0d] test: table-init removes every pin", cycle);
    check(init_done, "banks still report the last table-init done");
    write_register(CTRL, 32'h3);
    repeat (4) @(posedge clk);
    expect_register(STATUS, STATUS_INIT_BUSY, "a second table-init ignores the stale done");
    repeat (20) @(posedge clk);
    expect_register(STATUS, STATUS_INIT_DONE, "table-init done");
    write_register(INT_STATUS, 32'h1F);
    run_command(OP_UNPIN, 29'd2048, GX_TIER_FAR, ST_UNKNOWN_PAGE, "pins gone after table-init");
    for (int host = 0; host < 8; host++) begin
      expect_register(16'h0200 + 16'(16 * host), 32'd0, "occupancy zero after table-init");
    end
    @(negedge clk);
    stub_auto = 1'b0;
  endtask

  task automatic test_command_overflow();
    logic [31:0] data;
    logic [7:0] ids[$];
    logic [7:0] id;
    bit error;
    logic [31:0] unused;
    $display("[%0d] test: command queue overflow", cycle);
    write_register(QUEUE_STATUS, 32'h8000_0000);
    expect_register(QUEUE_STATUS, 32'h0000_0008, "empty queues");
    apb_access(1'b1, CMD, 32'h0000_1105, 4'hF, 1'b0, unused, error);
    check(error, "opcode 5 gets PSLVERR");
    apb_access(1'b1, CMD, 32'h0000_1100, 4'hF, 1'b0, unused, error);
    check(error, "opcode 0 gets PSLVERR");
    apb_access(1'b1, CMD, 32'h0000_1101, 4'hE, 1'b0, unused, error);
    check(error, "CMD without lane 0 gets PSLVERR");
    expect_register(QUEUE_STATUS, 32'h0000_0008, "rejected opcodes push nothing");

    // Sixteen quotas fill the completion queue and then the command queue
    write_register(CMD_TARGET, 32'd5);
    write_register(CMD_RESERVE, 32'd0);
    write_register(CMD_CAP, 32'd0);
    write_register(CMD_BUDGET, 32'd2);
    for (int command = 0; command < 17; command++) begin
      id = 8'(next_id);
      next_id++;
      ids.push_back(id);
      write_register(CMD, {16'd0, id, 5'd0, OP_QUOTA});
      if (command < CMD_DEPTH) begin
        repeat (20) @(posedge clk);
      end
    end
    repeat (40) @(posedge clk);
    read_register(QUEUE_STATUS, data);
    check(data[7:0] == 8'd0 && data[15:8] == 8'(CMD_DEPTH) && data[31], $sformatf(
          "queues full and overflow set (QUEUE_STATUS 0x%08h)", data));
    write_register(QUEUE_STATUS, 32'h8000_0000);
    read_register(QUEUE_STATUS, data);
    check(!data[31], "CMD_OVERFLOW cleared");
    for (int command = 0; command < 16; command++) begin
      wait_completion(ids[command], OP_QUOTA, ST_DONE, $sformatf("queued quota %0d", command));
    end
    repeat (20) @(posedge clk);
    expect_no_completion("the dropped command never completes");
    expect_register(QUEUE_STATUS, 32'h0000_0008, "queues empty again");
  endtask

  task automatic test_mid_traffic_reset();
    logic [7:0] id;
    $display("[%0d] test: reset in mid-traffic and an access right after", cycle);
    write_register(CTRL, 32'h1);
    write_register(CLASS_SHARE, 32'h55);
    @(negedge clk);
    stub_ready = 1'b0;
    send_command(OP_PIN, 29'd4200, GX_TIER_FAR, 3'd0, '0, '0, '0, id);
    repeat (10) @(posedge clk);
    check(mreq_valid, "a request is pending when reset comes");
    fork
      begin
        for (int step = 0; step < 12; step++) begin
          @(negedge clk);
          fault_valid = 4'($urandom);
          fault[0] = random_fault(0);
        end
        @(negedge clk);
        fault_valid = '0;
      end
      begin
        repeat (10) @(posedge clk);
        reset_with_access(1'b0, CLASS_SHARE, 32'h200, "mid-traffic reset");
      end
    join
    @(negedge clk);
    stub_ready = 1'b1;
    free_near  = '0;
    accepted.delete();
    repeat (4) @(posedge clk);
    test_reset_values();
    check(accepted.size() == 0, "no request after the reset");
  endtask

  initial begin
    passed  = 0;
    failed  = 0;
    cycle   = 0;
    next_id = 1;
    set_defaults();
    build_register_table();

    // Give the asynchronous reset a falling edge before the first clock
    rst_n = 1'b1;
    #(HALF_PERIOD / 4);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);

    $display("[%0d] test: APB access in the first cycle after reset", cycle);
    reset_with_access(1'b1, BUILD, 32'h0000_0228, "first reset");

    test_reset_values();
    test_read_write();
    test_special_fields();
    test_unmapped();
    test_status_inputs();
    test_policy_registers();

    // Start from a clean block for the behavior tests
    reset_with_access(1'b0, CLASS_SHARE, 32'h200, "second reset");
    test_fault_log();
    test_interrupts();
    test_table_init();
    test_command_overflow();
    test_commands();

    reset_with_access(1'b1, STATUS, 32'h0, "third reset");
    setup_pools();
    test_races();
    test_pin_full();
    test_mid_traffic_reset();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "control testbench failed");
    end
    $finish;
  end

endmodule

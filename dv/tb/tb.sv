// Top-level testbench

module tb;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_regs_pkg::*;
  import gx_tb_env_pkg::*;

  localparam gx_cfg_t CFG = TB_CFG;
  localparam int unsigned HOSTS = TB_HOSTS;
  localparam int unsigned NEAR_CHANS = TB_NEAR_CHANS;
  localparam int unsigned FAR_CHANS = TB_FAR_CHANS;
  localparam int unsigned CHANNELS = TB_CHANNELS;
  localparam int unsigned NEAR_LATENCY = 40;
  localparam int unsigned FAR_LATENCY = 120;
  localparam bit LOOPBACK = TB_LOOPBACK;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1.25 clk = ~clk;

  // Start in reset with a falling edge, so asynchronous resets act before the first clock
  initial #0.5 rst_n = 1'b0;

  // Ports of the block
  logic         [     HOSTS-1:0] host_req_valid;
  gx_host_req_t [     HOSTS-1:0] host_req;
  logic         [     HOSTS-1:0] host_req_credit;
  logic         [     HOSTS-1:0] host_rsp_valid;
  gx_host_rsp_t [     HOSTS-1:0] host_rsp;
  logic         [     HOSTS-1:0] host_rsp_credit;
  logic         [     HOSTS-1:0] flush_req;
  logic         [     HOSTS-1:0] flush_done;
  gx_axi_req_t  [NEAR_CHANS-1:0] near_axi_req;
  gx_axi_rsp_t  [NEAR_CHANS-1:0] near_axi_rsp;
  gx_axi_req_t  [ FAR_CHANS-1:0] far_axi_req;
  gx_axi_rsp_t  [ FAR_CHANS-1:0] far_axi_rsp;
  gx_axi_req_t  [  CHANNELS-1:0] axi_req;
  gx_axi_rsp_t  [  CHANNELS-1:0] axi_rsp;
  logic         [          15:0] paddr;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic         [          31:0] pwdata;
  logic         [           3:0] pstrb;
  logic         [           2:0] pprot;
  logic         [          31:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;

  // Block, or the loopback stand-in
`ifdef GX_TB_LOOPBACK
  `define GX_TB_DUT gx_tb_loopback
`elsif GX_TB_SMALL
  `define GX_TB_DUT gx_top_small
`elsif GX_TB_LAYOUT
  `define GX_TB_DUT gx_top_layout
`elsif GX_TB_ODD
  `define GX_TB_DUT gx_top_odd
`else
  `define GX_TB_DUT gx_top_large
`endif
  `GX_TB_DUT u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .host_req_valid(host_req_valid),
      .host_req(host_req),
      .host_req_credit(host_req_credit),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp(host_rsp),
      .host_rsp_credit(host_rsp_credit),
      .flush_req(flush_req),
      .flush_done(flush_done),
      .near_axi_req(near_axi_req),
      .near_axi_rsp(near_axi_rsp),
      .far_axi_req(far_axi_req),
      .far_axi_rsp(far_axi_rsp),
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
      .irq(irq)
  );

  // Host agents
  for (genvar host = 0; host < HOSTS; host++) begin : gen_host
    gx_tb_host #(
        .HOST(host)
    ) u_host (
        .clk(clk),
        .rst_n(rst_n),
        .req_valid(host_req_valid[host]),
        .req(host_req[host]),
        .req_credit(host_req_credit[host]),
        .rsp_valid(host_rsp_valid[host]),
        .rsp(host_rsp[host]),
        .rsp_credit(host_rsp_credit[host]),
        .flush_req(flush_req[host]),
        .flush_done(flush_done[host])
    );
  end

  // Memory models, near channels first
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : gen_channel
    if (channel < NEAR_CHANS) begin : gen_near
      assign axi_req[channel] = near_axi_req[channel];
      assign near_axi_rsp[channel] = axi_rsp[channel];
      gx_tb_axi_mem #(
          .CHANNEL(channel),
          .LATENCY(NEAR_LATENCY),
          .NAME($sformatf("near%0d", channel))
      ) u_mem (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (axi_req[channel]),
          .rsp  (axi_rsp[channel])
      );
    end else begin : gen_far
      assign axi_req[channel] = far_axi_req[channel-NEAR_CHANS];
      assign far_axi_rsp[channel-NEAR_CHANS] = axi_rsp[channel];
      gx_tb_axi_mem #(
          .CHANNEL(channel),
          .LATENCY(FAR_LATENCY),
          .NAME($sformatf("far%0d", channel - NEAR_CHANS))
      ) u_mem (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (axi_req[channel]),
          .rsp  (axi_rsp[channel])
      );
    end
  end

  gx_tb_apb u_apb (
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
      .pslverr(pslverr)
  );

  gx_tb_monitor #(
      .CFG(CFG)
  ) u_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .host_req_valid(host_req_valid),
      .host_req(host_req),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp(host_rsp),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp)
  );

  gx_tb_class_check #(
      .CHANNELS(CHANNELS)
  ) u_class_check (
      .clk(clk),
      .rst_n(rst_n),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready)
  );

  // Test program
  gx_tests u_tests ();

  // Reference model and shared state
  longint unsigned now;
  longint unsigned writes_at_reset;
  longint unsigned cycle_limit = 2_000_000;
  longint unsigned stall_limit = 50_000;
  longint unsigned last_progress;
  longint unsigned responses_seen;

  initial begin
    void'($value$plusargs("fail_limit=%d", print_limit));
    void'($value$plusargs("trace_first=%d", trace_first));
    void'($value$plusargs("trace_last=%d", trace_last));
    model = new(HOSTS, NEAR_CHANS, FAR_CHANS);
    backdoor = new();
    model.backdoor = backdoor;
    model.identity_map = LOOPBACK;
    env = new();
    note($sformatf(
         "testbench for %0d hosts, %0d near and %0d far channels%s",
         HOSTS,
         NEAR_CHANS,
         FAR_CHANS,
         LOOPBACK ? ", loopback stand-in" : ""
         ));
  end

  // Cycle count and watchdogs
  always @(posedge clk) begin
    automatic longint unsigned received = 0;
    automatic int unsigned outstanding = 0;
    now++;
    gx_check_pkg::cycle = now;
    ->tick;
    for (int host = 0; host < HOSTS; host++) begin
      if (host_ctl[host] != null) begin
        received += host_ctl[host].received;
        outstanding += host_ctl[host].outstanding;
      end
    end
    if (received != responses_seen || outstanding == 0) last_progress = now;
    responses_seen = received;
    if (now > cycle_limit) begin
      fail($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
      finish_test();
    end
    if (now - last_progress > stall_limit) begin
      fail($sformatf(
           "watchdog: no response for %0d cycles with %0d requests outstanding",
           stall_limit,
           outstanding
           ));
      finish_test();
    end
  end

  task automatic finish_test();
    automatic int unsigned outstanding = 0;
    for (int host = 0; host < HOSTS; host++) begin
      if (host_ctl[host] != null) outstanding += host_ctl[host].outstanding;
    end
    void'(expect_true(
        outstanding == 0, $sformatf("%0d requests without a response at the end", outstanding)
    ));
    u_class_check.report();
    note($sformatf(
         "model: %0d requests, %0d responses, %0d data checks",
         model.requests,
         model.responses,
         model.data_checks
         ));
    if (summary()) begin
      $finish;
    end else begin
      $fatal(1, "test failed");
    end
  endtask

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Assert the block reset, with the memory models and host agents, for some cycles
  task automatic reset_block(int unsigned length = 8);
    longint unsigned writes = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (mem[channel] != null) writes += mem[channel].writes;
    end
    @(posedge clk);
    rst_n <= 1'b0;
    if (model.pending_total() > 0) cover_hit("reset.in_traffic");
    @(posedge clk);
    model.on_reset(writes != writes_at_reset);
    writes_at_reset = writes;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    note("reset released");
  endtask

endmodule

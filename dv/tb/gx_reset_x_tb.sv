// Reset from unknown state, layout build

module gx_reset_x_tb;
  import gx_pkg::*;
  import gx_check_pkg::*;

  localparam gx_cfg_t CFG = GX_CFG_LAYOUT;
  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned NEAR_CHANS = CFG.near_chans;
  localparam int unsigned FAR_CHANS = CFG.far_chans;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 800;
  localparam int unsigned APB_PERIOD = 64;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1.25 clk = ~clk;

  // Ports of the block
  logic         [     HOSTS-1:0] host_req_valid = '0;
  gx_host_req_t [     HOSTS-1:0] host_req = '0;
  logic         [     HOSTS-1:0] host_req_credit;
  logic         [     HOSTS-1:0] host_rsp_valid;
  gx_host_rsp_t [     HOSTS-1:0] host_rsp;
  logic         [     HOSTS-1:0] host_rsp_credit = '0;
  logic         [     HOSTS-1:0] flush_req = '0;
  logic         [     HOSTS-1:0] flush_done;
  gx_axi_req_t  [NEAR_CHANS-1:0] near_axi_req;
  gx_axi_rsp_t  [NEAR_CHANS-1:0] near_axi_rsp;
  gx_axi_req_t  [ FAR_CHANS-1:0] far_axi_req;
  gx_axi_rsp_t  [ FAR_CHANS-1:0] far_axi_rsp;
  logic         [          15:0] paddr = '0;
  logic                          psel = 1'b0;
  logic                          penable = 1'b0;
  logic                          pwrite = 1'b0;
  logic         [          31:0] pwdata = '0;
  logic         [           3:0] pstrb = '0;
  logic         [           2:0] pprot = '0;
  logic         [          31:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;

  gx_top_layout u_dut (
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

  // Idle memories that take every address and write, and answer nothing
  for (genvar channel = 0; channel < NEAR_CHANS; channel++) begin : gen_near
    always_comb begin
      near_axi_rsp[channel] = '0;
      near_axi_rsp[channel].aw_ready = 1'b1;
      near_axi_rsp[channel].w_ready = 1'b1;
      near_axi_rsp[channel].ar_ready = 1'b1;
    end
  end
  for (genvar channel = 0; channel < FAR_CHANS; channel++) begin : gen_far
    always_comb begin
      far_axi_rsp[channel] = '0;
      far_axi_rsp[channel].aw_ready = 1'b1;
      far_axi_rsp[channel].w_ready = 1'b1;
      far_axi_rsp[channel].ar_ready = 1'b1;
    end
  end

  // Collect the control outputs, one name for each bit
  localparam int unsigned AXI_CONTROLS = 5;
  localparam int unsigned CONTROLS = 3 * HOSTS + AXI_CONTROLS * (NEAR_CHANS + FAR_CHANS) + 3;

  logic [CONTROLS-1:0] controls;
  string control_names[CONTROLS];
  int unsigned apb_reads;
  int unsigned first_unknown[CONTROLS];

  function automatic logic [AXI_CONTROLS-1:0] axi_controls(gx_axi_req_t req);
    return {req.aw_valid, req.w_valid, req.b_ready, req.ar_valid, req.r_ready};
  endfunction

  always_comb begin
    controls = {host_req_credit, host_rsp_valid, flush_done, pready, pslverr, irq};
    for (int channel = 0; channel < NEAR_CHANS; channel++) begin
      controls[3*HOSTS+3+AXI_CONTROLS*channel+:AXI_CONTROLS] = axi_controls(near_axi_req[channel]);
    end
    for (int channel = 0; channel < FAR_CHANS; channel++) begin
      controls[3*HOSTS+3+AXI_CONTROLS*(NEAR_CHANS+channel)+:AXI_CONTROLS] =
          axi_controls(far_axi_req[channel]);
    end
  end

  function automatic void name_controls();
    string axi_names[AXI_CONTROLS] = '{"r_ready", "ar_valid", "b_ready", "w_valid", "aw_valid"};
    control_names[0] = "irq";
    control_names[1] = "pslverr";
    control_names[2] = "pready";
    for (int host = 0; host < HOSTS; host++) begin
      control_names[3+host] = $sformatf("flush_done[%0d]", host);
      control_names[3+HOSTS+host] = $sformatf("host_rsp_valid[%0d]", host);
      control_names[3+2*HOSTS+host] = $sformatf("host_req_credit[%0d]", host);
    end
    for (int channel = 0; channel < NEAR_CHANS + FAR_CHANS; channel++) begin
      for (int bit_index = 0; bit_index < AXI_CONTROLS; bit_index++) begin
        control_names[3*HOSTS+3+AXI_CONTROLS*channel+bit_index] = $sformatf(
            "%s_axi_req[%0d].%s",
            channel < NEAR_CHANS ? "near" : "far",
            channel < NEAR_CHANS ? channel : channel - NEAR_CHANS,
            axi_names[bit_index]
        );
      end
    end
  endfunction

  // Read the first register now and then, so that pready and pslverr move
  task automatic apb_read(logic [15:0] addr);
    paddr <= addr;
    psel  <= 1'b1;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    psel <= 1'b0;
    penable <= 1'b0;
    apb_reads++;
  endtask

  initial begin
    int unsigned bad_cycles;
    name_controls();
    note(
        $sformatf(
        "reset from unknown state: %0d control outputs, %0d cycles in reset", CONTROLS, RESET_CYCLES
        ));

    // Show how much of the start is unknown, then assert reset before the first clock
    #0.25;
    note($sformatf(
         "%0d of %0d control outputs unknown before reset", $countbits(controls, 'x, 'z), CONTROLS
         ));
    #0.25 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    note("reset released");

    // Check every control output in the middle of each cycle
    fork
      begin
        for (int cycle_index = 0; cycle_index < CHECK_CYCLES; cycle_index++) begin
          @(negedge clk);
          cycle = cycle_index;
          if (!$isunknown(controls)) begin
            pass();
            continue;
          end
          bad_cycles++;
          for (int index = 0; index < CONTROLS; index++) begin
            if ($isunknown(controls[index]) && first_unknown[index] == 0) begin
              first_unknown[index] = cycle_index + 1;
              fail($sformatf(
                   "%s is %b from cycle %0d after reset",
                   control_names[index],
                   controls[index],
                   cycle_index
                   ));
            end
          end
        end
      end
      begin
        forever begin
          repeat (APB_PERIOD) @(posedge clk);
          apb_read(16'h0000);
        end
      end
    join_any
    disable fork;

    note($sformatf(
         "%0d of %0d cycles had an unknown control output, %0d register reads",
         bad_cycles,
         CHECK_CYCLES,
         apb_reads
         ));
    if (summary()) $finish;
    else $fatal(1, "unknown control outputs after reset");
  end

endmodule

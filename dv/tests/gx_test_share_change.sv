// Class share changed while pages copy

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_share_change;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam int unsigned CHANNELS = TB_CHANNELS;
  localparam int unsigned NEAR_CHANS = TB_NEAR_CHANS;
  localparam longint unsigned PAGES = 64;
  localparam logic [3:0] CLASS_QOS = 4'd1;
  localparam int unsigned PINS = 8;
  localparam longint unsigned FIRST_PIN_PAGE = 40;

  // Shares in turn, and how long each stays. The low share lasts well past one window, so that
  // windows lie wholly inside it.
  localparam int unsigned STAGES = 3;
  localparam int unsigned STAGE_SHARE[STAGES] = '{2048, 128, 1024};
  localparam int unsigned STAGE_LENGTH[STAGES] = '{0, 6_000, 0};
  localparam int unsigned COPIES_BEFORE_CHANGE = 64;

  setup_t setup;
  int unsigned stage;
  longint unsigned stage_start[STAGES];
  longint unsigned now;
  longint unsigned class_total[STAGES][CHANNELS][2];
  longint unsigned copy_reads;

  // Class transfers of each stage, and far class reads, which are copies
  always @(posedge tb.clk) begin
    now++;
    if (tb.rst_n === 1'b1) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (tb.axi_req[channel].ar_valid === 1'b1 && tb.axi_rsp[channel].ar_ready === 1'b1 &&
            tb.axi_req[channel].ar.qos == CLASS_QOS) begin
          class_total[stage][channel][0]++;
          if (channel >= NEAR_CHANS) copy_reads++;
        end
        if (tb.axi_req[channel].aw_valid === 1'b1 && tb.axi_rsp[channel].aw_ready === 1'b1 &&
            tb.axi_req[channel].aw.qos == CLASS_QOS) begin
          class_total[stage][channel][1]++;
        end
      end
    end
  end

  // Most class transfers the model allows in a window that ends now
  function automatic int unsigned limit_now();
    return model.class_window_limit(tb.u_class_check.now);
  endfunction

  task automatic set_share(int unsigned index);
    stage = index;
    stage_start[index] = cycle;
    env.reg_write(CLASS_SHARE, STAGE_SHARE[index]);
    note($sformatf("class share %0d, model limit of the window to now %0d", STAGE_SHARE[index],
                   limit_now()));
  endtask

  task automatic run();
    int unsigned ids[PINS];
    int unsigned owners[PINS];
    longint unsigned pages[PINS];
    cpl_status_e status;
    longint unsigned start;
    env.cycles(1);
    setup = default_setup(HOSTS, PAGES);
    setup.class_share = STAGE_SHARE[0];
    tb.reset_block();
    env.configure(setup);
    stage = 0;

    // Every host reads and writes its pages, the migrating ones among them
    for (int host = 0; host < HOSTS; host++) begin
      host_ctl[host].region_first.delete();
      host_ctl[host].region_lines.delete();
      host_ctl[host].add_region(host_line(host, FIRST_PIN_PAGE, 0), 8 * GX_LINES_PER_PAGE);
      host_ctl[host].add_region(host_line(host, 0, 0), 4 * GX_LINES_PER_PAGE);
      host_ctl[host].start_random(1_000_000, 20, 50);
    end

    // Pin eight pages at the first share
    set_share(0);
    for (int index = 0; index < PINS; index++) begin
      owners[index] = index % HOSTS;
      pages[index] = FIRST_PIN_PAGE + index;
      ids[index] = env.take_command_id();
      env.push_command(OP_PIN, env.pool_page(owners[index], pages[index]), 0, GX_TIER_NEAR, 0,
                       0, 0, ids[index]);
    end

    // Lower the share in mid-copy, then raise it again
    start = cycle;
    while (copy_reads < COPIES_BEFORE_CHANGE && cycle - start < 50_000) env.cycles(1);
    void'(expect_true(copy_reads >= COPIES_BEFORE_CHANGE, "copies never started"));
    note($sformatf("%0d copy reads issued", copy_reads));
    set_share(1);
    env.cycles(STAGE_LENGTH[1]);
    void'(expect_true(limit_now() == STAGE_SHARE[1], $sformatf(
                      "model limit %0d a whole window after the change to %0d", limit_now(),
                      STAGE_SHARE[1])));
    note($sformatf("%0d copy reads issued", copy_reads));
    set_share(2);

    for (int index = 0; index < PINS; index++) begin
      env.wait_completion(ids[index], 200_000, status);
      void'(expect_true(status == CPL_DONE, $sformatf(
                        "PIN of host %0d page %0d completed %s", owners[index], pages[index],
                        status.name())));
    end
    note($sformatf("%0d copy reads issued, pins done", copy_reads));
    for (int host = 0; host < HOSTS; host++) host_ctl[host].random_left = 0;
    env.wait_idle(100_000, "traffic");

    // Figures of each stage: transfers per channel against what the share allowed
    for (int index = 0; index < STAGES; index++) begin
      longint unsigned length = (index + 1 < STAGES ? stage_start[index+1] : cycle) -
          stage_start[index];
      for (int channel = 0; channel < CHANNELS; channel++) begin
        note($sformatf(
             "share %0d for %0d cycles, channel %0d: %0d class reads, %0d class writes, share allows %0d",
             STAGE_SHARE[index],
             length,
             channel,
             class_total[index][channel][0],
             class_total[index][channel][1],
             (length * STAGE_SHARE[index] + 4095) / 4096
             ));
      end
    end

    // Copies ran at the low share, and every page holds its data
    for (int channel = NEAR_CHANS; channel < CHANNELS; channel++) begin
      for (int index = 1; index < STAGES; index++) begin
        void'(expect_true(class_total[index][channel][0] > 0, $sformatf(
                          "far channel %0d: no copy read at share %0d", channel,
                          STAGE_SHARE[index])));
      end
    end
    for (int index = 0; index < PINS; index++) begin
      env.learn_frame(owners[index], pages[index], GX_TIER_NEAR);
    end
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule

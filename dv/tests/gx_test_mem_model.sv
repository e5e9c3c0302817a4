// Self-test of the AXI4 memory model

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_mem_model;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;

  localparam int unsigned CHANNEL = STORES - 1;
  localparam int unsigned LATENCY = 40;
  localparam int unsigned TRIALS = 200;

  typedef struct {
    logic [GX_AXI_ID_W-1:0] id;
    line_t data;
    logic [1:0] resp;
    longint unsigned cycle;
  } beat_t;

  logic rst_n;
  gx_axi_req_t req;
  gx_axi_rsp_t rsp;
  beat_t reads_seen[$];
  beat_t writes_seen[$];
  longint unsigned now;
  gx_tb_mem_store store;

  gx_tb_axi_mem #(
      .CHANNEL(CHANNEL),
      .LATENCY(LATENCY),
      .NAME("selftest")
  ) u_mem (
      .clk  (tb.clk),
      .rst_n(rst_n),
      .req  (req),
      .rsp  (rsp)
  );

  // Collect responses
  always @(posedge tb.clk) begin
    now++;
    if (rst_n === 1'b1 && rsp.r_valid && req.r_ready) begin
      reads_seen.push_back('{rsp.r.id, rsp.r.data, rsp.r.resp, now});
    end
    if (rst_n === 1'b1 && rsp.b_valid && req.b_ready) begin
      writes_seen.push_back('{rsp.b.id, '0, rsp.b.resp, now});
    end
  end

  function automatic gx_axi_ax_t ax(logic [GX_AXI_ID_W-1:0] id, caddr_t caddr);
    gx_axi_ax_t value = '0;
    value.id = id;
    value.addr = {caddr, 6'd0};
    value.size = GX_AXI_SIZE_64B;
    value.burst = GX_AXI_BURST_INCR;
    return value;
  endfunction

  task automatic send_read(logic [GX_AXI_ID_W-1:0] id, caddr_t caddr, output longint unsigned at);
    req.ar <= ax(id, caddr);
    req.ar_valid <= 1'b1;
    do @(posedge tb.clk); while (!rsp.ar_ready);
    at = now;

    // Idle for a cycle, so that the next call does not assign valid in the same step
    req.ar_valid <= 1'b0;
    @(posedge tb.clk);
  endtask

  task automatic send_write(logic [GX_AXI_ID_W-1:0] id, caddr_t caddr, line_t data,
                            mask_t strb = '1);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    req.aw <= ax(id, caddr);
    req.aw_valid <= 1'b1;
    req.w <= '{data, strb, 1'b1};
    req.w_valid <= 1'b1;
    do begin
      @(posedge tb.clk);
      if (req.aw_valid && rsp.aw_ready) begin
        address_done = 1'b1;
        req.aw_valid <= 1'b0;
      end
      if (req.w_valid && rsp.w_ready) begin
        data_done = 1'b1;
        req.w_valid <= 1'b0;
      end
    end while (!(address_done && data_done));
    @(posedge tb.clk);
  endtask

  task automatic wait_reads(int unsigned count, int unsigned limit = 2_000);
    for (int cycle = 0; cycle < limit && reads_seen.size() < count; cycle++) @(posedge tb.clk);
    void'(expect_true(
        reads_seen.size() >= count,
        $sformatf(
            "%0d of %0d read beats arrived", reads_seen.size(), count)
    ));
  endtask

  task automatic wait_writes(int unsigned count, int unsigned limit = 2_000);
    for (int cycle = 0; cycle < limit && writes_seen.size() < count; cycle++) @(posedge tb.clk);
    void'(expect_true(
        writes_seen.size() >= count,
        $sformatf(
            "%0d of %0d write responses arrived", writes_seen.size(), count)
    ));
  endtask

  task automatic local_reset();
    @(posedge tb.clk);
    rst_n <= 1'b0;
    req   <= '0;
    repeat (4) @(posedge tb.clk);
    rst_n <= 1'b1;
    @(posedge tb.clk);
    req.r_ready <= 1'b1;
    req.b_ready <= 1'b1;
    @(posedge tb.clk);
    reads_seen.delete();
    writes_seen.delete();
  endtask

  task automatic check_backdoor();
    caddr_t caddr = 38'h12_3456;
    line_t  data = random_line();
    note("backdoor and default content");
    void'(expect_true(
        store.read_line(
            caddr
        ) == fill_pattern(
            CHANNEL, caddr
        ),
        "unwritten line is not the fill pattern"
    ));
    store.write_line(caddr, data, 64'h00FF);
    void'(expect_true(
        store.read_line(
            caddr
        ) == merge_bytes(
            fill_pattern(CHANNEL, caddr), data, 64'h00FF
        ),
        "backdoor partial write"
    ));
  endtask

  task automatic check_in_order();
    caddr_t caddr = 38'h100;
    line_t data = random_line();
    longint unsigned issued;
    note("in-order mode: read after write, latency, partial write");
    store.set_timing(1'b0, 0, 0, 100);
    send_write(8'd1, caddr, data);
    send_read(8'd2, caddr, issued);
    wait_reads(1);
    wait_writes(1);
    void'(expect_true(reads_seen[0].data == data, "read after write returned old data"));
    void'(expect_true(
        reads_seen[0].cycle - issued >= LATENCY && reads_seen[0].cycle - issued <= LATENCY + 2,
        $sformatf(
            "read round trip %0d cycles, expected about %0d", reads_seen[0].cycle - issued, LATENCY)
    ));
    send_write(8'd3, caddr, ~data, 64'hF);
    wait_writes(2);
    void'(expect_true(
        store.read_line(
            caddr
        ) == merge_bytes(
            data, ~data, 64'hF
        ),
        "partial write changed other bytes"
    ));
    reads_seen.delete();
    writes_seen.delete();
  endtask

  // Two writes with different IDs to one line land in either order, and reads pass writes
  task automatic check_reordering();
    int unsigned first_landed_last = 0;
    int unsigned second_landed_last = 0;
    int unsigned read_saw_old = 0;
    int unsigned read_saw_new = 0;
    int unsigned responses_swapped = 0;
    longint unsigned issued;
    note("reordering mode: write order and reads ahead of writes");
    store.set_timing(1'b1, 6, 30, 100);
    for (int trial = 0; trial < TRIALS; trial++) begin
      caddr_t caddr = caddr_t'(38'h2000 + trial);
      line_t  first = random_line();
      line_t  second = random_line();
      line_t  old_value = store.read_line(caddr);
      send_write(8'd10, caddr, first);
      send_write(8'd11, caddr, second);
      send_read(8'd12, caddr, issued);
      wait_writes(2);
      wait_reads(1);
      if (store.read_line(caddr) == first) first_landed_last++;
      if (store.read_line(caddr) == second) second_landed_last++;
      if (writes_seen[0].id == 8'd11) responses_swapped++;
      if (reads_seen[0].data == old_value) read_saw_old++;
      else if (reads_seen[0].data == first || reads_seen[0].data == second) read_saw_new++;
      else fail($sformatf("trial %0d: read returned data never written", trial));
      reads_seen.delete();
      writes_seen.delete();
    end
    note($sformatf(
         "writes landed in order %0d times, reversed %0d times, reads ahead %0d of %0d",
         second_landed_last,
         first_landed_last,
         read_saw_old,
         TRIALS
         ));
    void'(expect_true(
        first_landed_last > 0 && second_landed_last > 0,
        "two writes with different IDs did not land in both orders"
    ));
    void'(expect_true(responses_swapped > 0, "write responses never came out of order"));
    void'(expect_true(
        read_saw_old > 0 && read_saw_new > 0,
        "reads never passed, or never followed, an earlier write"
    ));
    void'(expect_true(
        first_landed_last + second_landed_last == TRIALS, "a write did not land whole"
    ));
  endtask

  // Responses of one ID keep their order even when reordering
  task automatic check_same_id();
    longint unsigned issued;
    bit ordered = 1'b1;
    note("same-ID reads keep their order");
    store.set_timing(1'b1, 20, 0, 100);
    store.check_unique_ids = 1'b0;
    for (int index = 0; index < 16; index++) begin
      store.write_line(caddr_t'(38'h3000 + index), {16{32'(index)}});
      send_read(8'd5, caddr_t'(38'h3000 + index), issued);
    end
    wait_reads(16);
    for (int index = 0; index < 16; index++) begin
      if (reads_seen[index].data[31:0] != 32'(index)) ordered = 1'b0;
    end
    void'(expect_true(ordered, "reads with one ID came back out of order"));
    store.check_unique_ids = 1'b1;
    reads_seen.delete();
  endtask

  task automatic check_errors();
    caddr_t bad = 38'h4000;
    line_t before_write;
    longint unsigned issued;
    note("error injection by address");
    store.set_timing(1'b0, 0, 0, 100);
    void'(store.add_error(bad, bad + 3, 1'b1, 1'b1));
    before_write = store.read_line(bad + 1);
    send_read(8'd20, bad, issued);
    send_write(8'd21, bad + 1, random_line());
    send_read(8'd22, bad + 8, issued);
    wait_reads(2);
    wait_writes(1);
    void'(expect_true(reads_seen[0].resp == GX_AXI_RESP_SLVERR, "read in error range not SLVERR"));
    void'(expect_true(reads_seen[1].resp == GX_AXI_RESP_OKAY, "read outside the range erred"));
    void'(expect_true(writes_seen[0].resp == GX_AXI_RESP_SLVERR, "write in range not SLVERR"));
    void'(expect_true(store.read_line(bad + 1) == before_write, "write with an error landed"));
    store.clear_rules();
    reads_seen.delete();
    writes_seen.delete();
    note("extra delay by address");
    void'(store.add_delay(bad, bad, 1'b1, 1'b0, 100));
    send_read(8'd23, bad, issued);
    wait_reads(1);
    void'(expect_true(
        reads_seen[0].cycle - issued >= LATENCY + 100,
        $sformatf(
            "delayed read took %0d cycles", reads_seen[0].cycle - issued)
    ));
    void'(expect_true(store.rule_hits(0) == 1, "delay rule hit count"));
    store.clear_rules();
    reads_seen.delete();
  endtask

  // 256 reads in flight at most, and nothing left after a reset
  task automatic check_depth_and_reset();
    longint unsigned issued = now;
    int unsigned accepted = 0;
    note("256 reads in flight, then reset with reads outstanding");
    store.set_timing(1'b0, 0, 0, 100);
    store.check_ready_high = 1'b0;
    req.r_ready <= 1'b0;
    store.check_unique_ids = 1'b0;
    for (int index = 0; index < 320; index++) begin
      req.ar <= ax(8'(index), caddr_t'(38'h5000 + index));
      req.ar_valid <= 1'b1;
      do begin
        @(posedge tb.clk);
        if (rsp.ar_ready) accepted++;
      end while (!rsp.ar_ready && now - issued < 100);
      if (!rsp.ar_ready) break;
      issued = now;
    end

    // Reset with the last read still offered, which the reset clears
    store.check_unique_ids = 1'b1;
    void'(expect_true(accepted == 256, $sformatf("%0d reads accepted with R stalled", accepted)));
    local_reset();
    store.check_ready_high = 1'b1;
    repeat (300) @(posedge tb.clk);
    void'(expect_true(
        reads_seen.size() == 0, $sformatf("%0d read beats after reset", reads_seen.size())
    ));
    send_read(8'd0, caddr_t'(38'h5000), issued);
    wait_reads(1);
    reads_seen.delete();
  endtask

  // The ID check of the model must fire on a reused ID
  task automatic check_id_reuse();
    longint unsigned issued;
    note("the model reports an ID reused before its response");
    store.set_timing(1'b0, 0, 0, 100);
    expecting_failure = 1'b1;
    expected_failures = 0;
    send_read(8'd7, caddr_t'(38'h6000), issued);
    send_read(8'd7, caddr_t'(38'h6001), issued);
    wait_reads(2);
    expecting_failure = 1'b0;
    void'(expect_true(expected_failures == 1, "reused ID not reported"));
    reads_seen.delete();
  endtask

  initial begin
    rst_n = 1'b1;
    req   = '0;
    #0.5 rst_n = 1'b0;
  end

  task automatic run();
    tb.reset_block();
    store = mem[CHANNEL];
    local_reset();
    check_backdoor();
    check_in_order();
    check_reordering();
    check_same_id();
    check_errors();
    check_depth_and_reset();
    check_id_reuse();
    note($sformatf(
         "%0d reads, %0d writes, %0d reads ahead of writes, %0d swapped writes",
         store.reads,
         store.writes,
         store.reads_passed_write,
         store.writes_swapped
         ));
    void'(expect_true(
        store.reads_passed_write > 0 && store.writes_swapped > 0,
        "the model's own overtaking counters stayed zero"
    ));
    tb.finish_test();
  endtask

endmodule

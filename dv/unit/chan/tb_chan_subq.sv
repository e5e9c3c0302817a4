// Sub-queue bank against a reference queue

module tb_chan_subq_one
  import gx_pkg::*;
#(
    parameter int unsigned DEPTH = 14,
    parameter int unsigned HOSTS = 8,
    parameter int unsigned SEED  = 1
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   run,
    output longint checks,
    output int     failures
);

  localparam int HASH_W = 12;

  function automatic gx_cfg_t make_cfg();
    gx_cfg_t cfg;
    cfg = GX_CFG_LARGE;
    cfg.hosts = HOSTS;
    cfg.xq_depth = DEPTH;
    return cfg;
  endfunction

  localparam gx_cfg_t CFG = make_cfg();

  logic push;
  gx_xreq_t push_data;
  logic [HOSTS-1:0] pop;
  logic [HOSTS-1:0] pop_next;
  logic read_valid;
  logic [HOSTS-1:0] read_onehot;
  logic read_position;
  logic write_valid;
  logic [HOSTS-1:0] write_onehot;
  logic write_position;
  logic [HOSTS-1:0] head_valid;
  gx_xreq_t [HOSTS-1:0] head;
  logic [HOSTS-1:0][HASH_W-1:0] head_hash;
  logic [HOSTS-1:0] next_valid;
  gx_xreq_t [HOSTS-1:0] next;
  logic [HOSTS-1:0][HASH_W-1:0] next_hash;

  gx_chan_subq_bank #(
      .CFG   (CFG),
      .HASH_W(HASH_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(push_data),
      .pop(pop),
      .pop_next(pop_next),
      .read_valid(read_valid),
      .read_onehot(read_onehot),
      .read_position(read_position),
      .write_valid(write_valid),
      .write_onehot(write_onehot),
      .write_position(write_position),
      .head_valid(head_valid),
      .head(head),
      .head_hash(head_hash),
      .next_valid(next_valid),
      .next(next),
      .next_hash(next_hash)
  );

  gx_xreq_t model[HOSTS][$];
  int unsigned state;
  longint serial;
  int idle_cycles[HOSTS];
  int unsigned pop_rate;
  longint double_fetches;
  longint single_fetches;
  longint stores;

  function automatic logic [HASH_W-1:0] line_hash(input logic [GX_CADDR_W-1:0] caddr);
    logic [HASH_W-1:0] folded;
    folded = '0;
    for (int i = 0; i < GX_CADDR_W; i += HASH_W) begin
      folded ^= HASH_W'(caddr >> i);
    end
    return folded;
  endfunction

  function automatic int unsigned draw(int unsigned range);
    state = state * 1103515245 + 12345;
    return (state >> 8) % range;
  endfunction

  task automatic fail(input string what);
    failures++;
    if (failures <= 10) begin
      $error("depth %0d hosts %0d: %s", DEPTH, HOSTS, what);
    end
  endtask

  // Count the body traffic, so that a run that never reaches the RAM fails
  for (genvar h = 0; h < HOSTS; h++) begin : g_count
    always @(posedge clk) begin
      if (rst_n && run) begin
        if (u_dut.g_host[h].u_subq.fetch_count == 2'd2) double_fetches++;
        if (u_dut.g_host[h].u_subq.fetch_count == 2'd1) single_fetches++;
        if (u_dut.g_host[h].u_subq.store) stores++;
      end
    end
  end

  // Report the body traffic at the end of the run
  always @(negedge run) begin
    $display("tb_chan_subq: depth %0d hosts %0d, %0d stores, %0d single and %0d double fetches",
             DEPTH, HOSTS, stores, single_fetches, double_fetches);
    if (DEPTH > 3 && (stores == 0 || single_fetches == 0 || (DEPTH > 4 && double_fetches == 0))) begin
      fail("the run never exercised the body");
    end
  end

  initial begin
    state = SEED;
    serial = 0;
    checks = 0;
    failures = 0;
    push = 1'b0;
    push_data = '0;
    pop = '0;
    pop_next = '0;
    read_valid = 1'b0;
    read_onehot = '0;
    read_position = 1'b0;
    write_valid = 1'b0;
    write_onehot = '0;
    write_position = 1'b0;
    foreach (idle_cycles[h]) idle_cycles[h] = 0;
    pop_rate = 4;
    double_fetches = 0;
    single_fetches = 0;
    stores = 0;
  end

  // Drive stages, pops and pushes after each edge
  always @(posedge clk) begin
    if (rst_n && run) begin
      int   read_host;
      int   write_host;
      int   host;
      logic read_pop;
      logic write_pop;

      #1;
      // Check the outputs against the model
      for (int h = 0; h < HOSTS; h++) begin
        if (head_valid[h]) begin
          checks++;
          if (model[h].size() == 0) fail($sformatf("host %0d head without entry", h));
          else if (head[h] != model[h][0]) fail($sformatf("host %0d head out of order", h));
          else if (head_hash[h] != line_hash(head[h].caddr))
            fail($sformatf("host %0d head hash", h));
        end
        if (next_valid[h]) begin
          checks++;
          if (!head_valid[h]) fail($sformatf("host %0d next without head", h));
          if (model[h].size() < 2) fail($sformatf("host %0d next without entry", h));
          else if (next[h] != model[h][1]) fail($sformatf("host %0d next out of order", h));
          else if (next_hash[h] != line_hash(next[h].caddr))
            fail($sformatf("host %0d next hash", h));
        end
        // A missing place may last one cycle after a double pop only
        if ((model[h].size() > 0 && !head_valid[h]) || (model[h].size() > 1 && !next_valid[h])) begin
          idle_cycles[h]++;
          if (idle_cycles[h] > 1)
            fail($sformatf("host %0d entry missing for %0d cycles", h, idle_cycles[h]));
        end else begin
          idle_cycles[h] = 0;
        end
      end

      // Change between draining and filling phases
      if (draw(400) == 0) begin
        pop_rate = 1 + draw(8);
      end

      // Place the stages, in this bank or elsewhere
      read_valid = draw(8) != 0;
      write_valid = draw(8) != 0;
      read_host = (draw(2) == 0) ? 0 : draw(HOSTS + 1);
      write_host = (draw(3) == 0) ? read_host : draw(HOSTS + 1);
      read_onehot = (read_host < HOSTS) ? HOSTS'(1) << read_host : '0;
      write_onehot = (write_host < HOSTS) ? HOSTS'(1) << write_host : '0;
      read_position = draw(2) == 1;
      write_position = draw(2) == 1;
      if (read_valid && write_valid && read_host == write_host) begin
        write_position = !read_position;
      end

      // Pop where the stage's entry is there
      pop = '0;
      pop_next = '0;
      read_pop = read_valid && read_host < HOSTS && draw(8) < pop_rate &&
          (read_position ? next_valid[read_host] : head_valid[read_host]);
      write_pop = write_valid && write_host < HOSTS && draw(8) < pop_rate &&
          (write_position ? next_valid[write_host] : head_valid[write_host]);
      if (read_pop) begin
        if (read_position) pop_next[read_host] = 1'b1;
        else pop[read_host] = 1'b1;
      end
      if (write_pop) begin
        if (write_position) pop_next[write_host] = 1'b1;
        else pop[write_host] = 1'b1;
      end

      // Append to a host with room before the pops
      host = (draw(2) == 0) ? 0 : draw(HOSTS);
      push = draw(4) != 0 && model[host].size() < DEPTH;
      push_data = '0;
      if (push) begin
        serial++;
        push_data.host  = GX_HOST_W'(host);
        push_data.caddr = GX_CADDR_W'(serial * 64'h9e37_79b9);
        push_data.tag   = GX_TAG_W'(serial);
        push_data.kind  = gx_xkind_e'(draw(3));
      end

      // Update the model as the edge will
      for (int h = 0; h < HOSTS; h++) begin
        if (pop[h] && pop_next[h]) begin
          void'(model[h].pop_front());
          void'(model[h].pop_front());
        end else if (pop[h]) begin
          void'(model[h].pop_front());
        end else if (pop_next[h]) begin
          model[h].delete(1);
        end
      end
      if (push) begin
        model[host].push_back(push_data);
      end
    end else begin
      push <= 1'b0;
      pop <= '0;
      pop_next <= '0;
      read_valid <= 1'b0;
      write_valid <= 1'b0;
    end
  end

endmodule

module tb_chan_subq;
  localparam longint CYCLES = 20_000;
  localparam int CONFIGS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run = 1'b0;
  longint checks[CONFIGS];
  int failures[CONFIGS];

  always #5 clk = !clk;

  tb_chan_subq_one #(
      .DEPTH(14),
      .HOSTS(8),
      .SEED (11)
  ) u_large (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .checks(checks[0]),
      .failures(failures[0])
  );
  tb_chan_subq_one #(
      .DEPTH(14),
      .HOSTS(2),
      .SEED (12)
  ) u_small (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .checks(checks[1]),
      .failures(failures[1])
  );
  tb_chan_subq_one #(
      .DEPTH(8),
      .HOSTS(3),
      .SEED (13)
  ) u_odd (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .checks(checks[2]),
      .failures(failures[2])
  );
  tb_chan_subq_one #(
      .DEPTH(4),
      .HOSTS(2),
      .SEED (14)
  ) u_layout (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .checks(checks[3]),
      .failures(failures[3])
  );
  tb_chan_subq_one #(
      .DEPTH(2),
      .HOSTS(2),
      .SEED (15)
  ) u_two (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .checks(checks[4]),
      .failures(failures[4])
  );
  tb_chan_subq_one #(
      .DEPTH(3),
      .HOSTS(4),
      .SEED (16)
  ) u_three (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .checks(checks[5]),
      .failures(failures[5])
  );
  tb_chan_subq_one #(
      .DEPTH(5),
      .HOSTS(5),
      .SEED (17)
  ) u_five (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .checks(checks[6]),
      .failures(failures[6])
  );
  tb_chan_subq_one #(
      .DEPTH(12),
      .HOSTS(7),
      .SEED (18)
  ) u_twelve (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .checks(checks[7]),
      .failures(failures[7])
  );

  initial begin
    int total;
    longint checked;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    run = 1'b1;
    for (longint cycle = 0; cycle < CYCLES; cycle += CYCLES / 4) begin
      repeat (CYCLES / 4) @(posedge clk);
      $display("tb_chan_subq: %0d of %0d cycles", cycle + CYCLES / 4, CYCLES);
    end
    run = 1'b0;
    repeat (2) @(posedge clk);
    total   = 0;
    checked = 0;
    for (int i = 0; i < CONFIGS; i++) begin
      $display("tb_chan_subq: configuration %0d, %0d checks, %0d failures", i, checks[i],
               failures[i]);
      if (checks[i] == 0) begin
        $error("configuration %0d made no checks", i);
        total++;
      end
      total += failures[i];
      checked += checks[i];
    end
    if (total != 0) begin
      $error("%0d failures", total);
    end
    $display("%0d passed, %0d failed", checked, total);
    $finish;
  end
endmodule

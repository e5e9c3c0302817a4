// Channel sub-queues of one bank

module gx_chan_subq_bank
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned HASH_W = 12
) (
    input logic clk,
    input logic rst_n,

    input logic     push,
    input gx_xreq_t push_data,

    input logic [CFG.hosts-1:0] pop,
    input logic [CFG.hosts-1:0] pop_next,

    // Issue stages, with the sub-queues of this bank as a one-hot word
    input logic                 read_valid,
    input logic [CFG.hosts-1:0] read_onehot,
    input logic                 read_position,
    input logic                 write_valid,
    input logic [CFG.hosts-1:0] write_onehot,
    input logic                 write_position,

    output logic     [CFG.hosts-1:0]             head_valid,
    output gx_xreq_t [CFG.hosts-1:0]             head,
    output logic     [CFG.hosts-1:0][HASH_W-1:0] head_hash,
    output logic     [CFG.hosts-1:0]             next_valid,
    output gx_xreq_t [CFG.hosts-1:0]             next,
    output logic     [CFG.hosts-1:0][HASH_W-1:0] next_hash
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned DEPTH = CFG.xq_depth;
  localparam int unsigned BODY = (DEPTH > 3) ? DEPTH - 3 : 0;
  localparam int unsigned INDEX_W = (BODY > 1) ? $clog2(BODY) : 1;
  localparam int unsigned PART_W = (BODY > 1) ? $clog2(BODY) : 0;
  localparam int unsigned WORDS = HOSTS << PART_W;
  localparam int unsigned ADDRESS_W = $clog2(WORDS);
  localparam int unsigned HOST_W = ADDRESS_W - PART_W;
  localparam int unsigned READ_PORT = 0;
  localparam int unsigned WRITE_PORT = 1;

  logic [HOSTS-1:0] read_here;
  logic [HOSTS-1:0] write_here;
  logic same_queue;
  logic [HOSTS-1:0] fetch_port;
  logic [HOSTS-1:0][1:0] fetch_count;
  logic [HOSTS-1:0][INDEX_W-1:0] read_index;
  logic [HOSTS-1:0][INDEX_W-1:0] second_index;
  logic [HOSTS-1:0] store;
  logic [HOSTS-1:0][INDEX_W-1:0] write_index;
  logic [1:0] port_enable;
  logic [1:0][ADDRESS_W-1:0] port_address;
  gx_xreq_t [1:0] port_data;
  logic [ADDRESS_W-1:0] store_address;

  // Host partitions of the body RAM, 2**PART_W words each
  function automatic logic [ADDRESS_W-1:0] word_of(input logic [HOST_W-1:0] host,
                                                   input logic [INDEX_W-1:0] index);
    return (ADDRESS_W'(host) << PART_W) | ADDRESS_W'(index);
  endfunction

  // Give each stage the RAM port of its own number
  // When both stages hold the same sub-queue, the one at the head takes the
  // first fetch and the one behind it the second, so both addresses come from
  // registers and only the enables wait for the pops.
  assign read_here  = {HOSTS{read_valid}} & read_onehot;
  assign write_here = {HOSTS{write_valid}} & write_onehot;
  assign same_queue = (read_here & write_here) != '0;

  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      fetch_port[h] = write_here[h] && (!read_here[h] || !write_position);
    end
  end

  // Keep one sub-queue per host
  for (genvar h = 0; h < HOSTS; h++) begin : g_host
    gx_chan_subq #(
        .DEPTH  (DEPTH),
        .HASH_W (HASH_W),
        .INDEX_W(INDEX_W)
    ) u_subq (
        .clk(clk),
        .rst_n(rst_n),
        .push(push && push_data.host == GX_HOST_W'(h)),
        .push_data(push_data),
        .pop(pop[h]),
        .pop_next(pop_next[h]),
        .head_valid(head_valid[h]),
        .head(head[h]),
        .head_hash(head_hash[h]),
        .next_valid(next_valid[h]),
        .next(next[h]),
        .next_hash(next_hash[h]),
        .fetch_port(fetch_port[h]),
        .fetch_count(fetch_count[h]),
        .read_index(read_index[h]),
        .second_index(second_index[h]),
        .store(store[h]),
        .write_index(write_index[h]),
        .port_data(port_data)
    );
  end

  if (BODY > 0) begin : g_body
    // Address both ports from the stage registers
    always_comb begin
      port_enable  = '0;
      port_address = '0;
      for (int h = 0; h < HOSTS; h++) begin
        if (read_onehot[h]) begin
          port_address[READ_PORT] |=
              word_of(HOST_W'(h), (same_queue && read_position) ? second_index[h] : read_index[h]);
        end
        if (write_onehot[h]) begin
          port_address[WRITE_PORT] |=
              word_of(HOST_W'(h), (same_queue && write_position) ? second_index[h] : read_index[h]);
        end
        if (read_here[h] && (fetch_count[h] == 2'd2
            || (fetch_count[h] == 2'd1 && fetch_port[h] == 1'(READ_PORT)))) begin
          port_enable[READ_PORT] = 1'b1;
        end
        if (write_here[h] && (fetch_count[h] == 2'd2
            || (fetch_count[h] == 2'd1 && fetch_port[h] == 1'(WRITE_PORT)))) begin
          port_enable[WRITE_PORT] = 1'b1;
        end
      end
    end

    // Store behind the sub-queue of the pushing host
    always_comb begin
      store_address = '0;
      for (int h = 0; h < HOSTS; h++) begin
        if (push_data.host == GX_HOST_W'(h)) begin
          store_address = word_of(HOST_W'(h), write_index[h]);
        end
      end
    end

    // Keep two copies written alike, one per read port
    // Every append writes its word, also when it goes to a register, so that
    // the pops stay off the write enable. That word is free and unread then.
    for (genvar copy = 0; copy < 2; copy++) begin : g_copy
      gx_ram_1r1w #(
          .WIDTH($bits(gx_xreq_t)),
          .DEPTH(WORDS)
      ) u_body (
          .clk(clk),
          .read_enable(port_enable[copy]),
          .read_address(port_address[copy]),
          .read_data(port_data[copy]),
          .write_enable(push),
          .write_address(store_address),
          .write_data(push_data)
      );
    end
  end else begin : g_no_body
    assign port_enable = '0;
    assign port_address = '0;
    assign port_data = '0;
    assign store_address = '0;
  end

`ifndef SYNTHESIS
  a_one_store :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(store));

  if (BODY == 0) begin : g_no_body_checks
    a_no_store :
    assert property (@(posedge clk) disable iff (!rst_n) store == '0);
  end

  for (genvar port = 0; port < 2; port++) begin : g_port_checks
    logic [HOSTS-1:0] owner;
    logic owner_one;
    int unsigned owner_host;
    logic [ADDRESS_W-1:0] index_part;

    assign owner = (port == READ_PORT) ? read_here : write_here;
    assign owner_one = $onehot(owner);
    assign owner_host = $clog2(owner);
    assign index_part = port_address[port] & ADDRESS_W'((1 << PART_W) - 1);

    a_read_in_partition :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_enable[port] |-> owner_one && 32'(port_address[port] >> PART_W) == owner_host
        && 32'(index_part) < BODY);

    a_no_read_of_store :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_enable[port] && push |-> port_address[port] != store_address);
  end

  if (BODY > 0) begin : g_body_checks
    a_store_in_partition :
    assert property (@(posedge clk) disable iff (!rst_n)
      push |-> store_address >> PART_W == ADDRESS_W'(push_data.host)
        && 32'(store_address & ADDRESS_W'((1 << PART_W) - 1)) < BODY);
  end

  a_both_ports_on_double_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_enable == 2'b11 && same_queue |-> (pop & pop_next) != '0);
`endif

endmodule

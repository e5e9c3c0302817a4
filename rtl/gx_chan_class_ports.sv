// Channel class port requests

module gx_chan_class_ports
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter bit NEAR = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Class ports
    input  logic     [CFG.banks+1:0] creq_valid,
    output logic     [CFG.banks+1:0] creq_ready,
    input  gx_creq_t [CFG.banks+1:0] creq,
    output logic     [CFG.hosts-1:0] creq_host_ready,

    // Table reads charged to a host, queued per host
    output logic [CFG.hosts-1:0] queue_valid,
    input  logic [CFG.hosts-1:0] queue_pop,

    // Read request of the host pick or the list port
    input  logic                                  list_pick,
    input  logic         [gx_log2(CFG.hosts)-1:0] host_pick,
    output logic                                  list_valid,
    input  logic                                  list_take,
    output gx_ckind_e                             read_kind,
    output logic         [        GX_CADDR_W-1:0] read_caddr,
    output gx_src_unit_e                          read_unit,
    output logic         [       GX_SOURCE_W-3:0] read_source,

    // Table write request
    output logic                                  write_valid,
    input  logic                                  write_take,
    output gx_ckind_e                             write_kind,
    output logic         [        GX_CADDR_W-1:0] write_caddr,
    output gx_src_unit_e                          write_unit,
    output logic         [       GX_SOURCE_W-3:0] write_source,
    output logic                                  write_charge_valid,
    output logic         [gx_log2(CFG.hosts)-1:0] write_charge_host,
    output logic         [         GX_DATA_W-1:0] write_data,

    // Copy write accepted from the migration port
    input logic copy_write_take
);

  localparam int unsigned PORTS = CFG.banks + 2;
  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned TABLE_QUEUE_DEPTH = 2;
  localparam int unsigned MIGRATE_PORT = CFG.banks;
  localparam int unsigned PORT_W = $clog2(PORTS);
  localparam int unsigned HOST_W = gx_log2(CFG.hosts);
  localparam int unsigned SOURCE_W = GX_SOURCE_W - 2;

  typedef struct packed {
    gx_ckind_e kind;
    logic [GX_CADDR_W-1:0] caddr;
    gx_src_unit_e unit;
    logic [SOURCE_W-1:0] source;
    logic charge_valid;
    logic [GX_HOST_W-1:0] charge_host;
  } port_request_t;

  typedef struct packed {
    gx_ckind_e kind;
    logic [GX_CADDR_W-1:0] caddr;
    gx_src_unit_e unit;
    logic [SOURCE_W-1:0] source;
  } table_read_t;

  logic [PORTS-1:0] table_port;
  logic [PORTS-1:0] table_read_request;
  logic [PORTS-1:0] queue_request;
  logic [PORTS-1:0] list_read_request;
  logic [PORTS-1:0] queue_grant;
  logic [PORT_W-1:0] queue_port;
  logic queue_port_valid;
  logic [HOST_W-1:0] queue_port_host;
  logic [HOSTS-1:0] queue_room;
  logic [HOSTS-1:0] queue_push;
  table_read_t [HOSTS-1:0] queue_head;
  table_read_t queue_in;
  logic [PORTS-1:0] table_write_request;
  logic [PORTS-1:0] read_grant;
  logic [PORT_W-1:0] read_port;
  logic [PORTS-1:0] write_grant;
  logic [PORT_W-1:0] write_port;
  table_read_t read_request;
  port_request_t write_request;

  // Find table and list requests
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      table_port[p] = NEAR && (p != MIGRATE_PORT);
      table_read_request[p] = table_port[p] && creq_valid[p]
          && (creq[p].kind == GX_CLS_TABLE_READ || creq[p].kind == GX_CLS_LIST_READ);
      table_write_request[p] = table_port[p] && creq_valid[p]
          && (creq[p].kind == GX_CLS_TABLE_WRITE || creq[p].kind == GX_CLS_LIST_WRITE);
    end
  end

  // Split reads charged to a host from list reads
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      queue_request[p] = table_read_request[p] && creq[p].charge_valid
          && queue_room[HOST_W'(creq[p].charge_host)];
      list_read_request[p] = table_read_request[p] && !creq[p].charge_valid;
    end
  end

  assign creq_host_ready = queue_room;

  // Move one charged table read a cycle into its host's queue
  gx_rr_arb #(
      .N(PORTS)
  ) u_queue_port_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(queue_request),
      .advance(queue_port_valid),
      .grant(queue_grant),
      .grant_index(queue_port),
      .grant_valid(queue_port_valid)
  );

  always_comb begin
    queue_in = '0;
    queue_port_host = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (queue_port == PORT_W'(p)) begin
        queue_in = '{
            kind: creq[p].kind,
            caddr: creq[p].caddr,
            unit: creq[p].unit,
            source: creq[p].source
        };
        queue_port_host = HOST_W'(creq[p].charge_host);
      end
    end
    for (int h = 0; h < HOSTS; h++) begin
      queue_push[h] = queue_port_valid && queue_port_host == HOST_W'(h);
    end
  end

  for (genvar h = 0; h < HOSTS; h++) begin : g_table_queue
    gx_fifo #(
        .T(table_read_t),
        .DEPTH(TABLE_QUEUE_DEPTH)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(queue_push[h]),
        .push_ready(queue_room[h]),
        .push_data(queue_in),
        .pop_valid(queue_valid[h]),
        .pop_ready(queue_pop[h]),
        .pop_data(queue_head[h]),
        // verilator lint_off PINCONNECTEMPTY
        .count()
        // verilator lint_on PINCONNECTEMPTY
    );
  end

  // Select the granted port requests
  always_comb begin
    read_request = '0;
    write_request = '0;
    write_data = '0;
    if (!list_pick) begin
      read_request = queue_head[host_pick];
    end
    for (int p = 0; p < PORTS; p++) begin
      if (read_port == PORT_W'(p) && list_pick) begin
        read_request = '{
            kind: creq[p].kind,
            caddr: creq[p].caddr,
            unit: creq[p].unit,
            source: creq[p].source
        };
      end
      if (write_port == PORT_W'(p)) begin
        write_request = '{
            kind: creq[p].kind,
            caddr: creq[p].caddr,
            unit: creq[p].unit,
            source: creq[p].source,
            charge_valid: creq[p].charge_valid,
            charge_host: creq[p].charge_host
        };
        write_data = creq[p].data;
      end
    end
  end

  assign read_kind = read_request.kind;
  assign read_caddr = read_request.caddr;
  assign read_unit = read_request.unit;
  assign read_source = read_request.source;
  assign write_kind = write_request.kind;
  assign write_caddr = write_request.caddr;
  assign write_unit = write_request.unit;
  assign write_source = write_request.source;
  assign write_charge_valid = write_request.charge_valid;
  assign write_charge_host = HOST_W'(write_request.charge_host);

  gx_rr_arb #(
      .N(PORTS)
  ) u_read_port_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(list_read_request),
      .advance(list_take),
      .grant(read_grant),
      .grant_index(read_port),
      .grant_valid(list_valid)
  );

  gx_rr_arb #(
      .N(PORTS)
  ) u_write_port_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(table_write_request),
      .advance(write_take),
      .grant(write_grant),
      .grant_index(write_port),
      .grant_valid(write_valid)
  );

  // Accept the granted port requests
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      creq_ready[p] = (queue_port_valid && queue_port == PORT_W'(p))
          || (list_take && read_port == PORT_W'(p))
          || (write_take && write_port == PORT_W'(p))
          || (copy_write_take && p == MIGRATE_PORT);
    end
  end

`ifndef SYNTHESIS
  a_list_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    (list_take |-> list_valid && list_pick && read_grant[read_port])
    and (write_take |-> write_valid && write_grant[write_port]));

  a_queue_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_pop & ~queue_valid) == '0);

  a_queue_port_granted :
  assert property (@(posedge clk) disable iff (!rst_n) queue_port_valid |-> queue_grant[queue_port]);

  a_queue_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_push & ~queue_room) == '0);

  a_copy_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_write_take |-> creq_valid[MIGRATE_PORT] && !write_take);

  a_takes_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {creq_valid, queue_pop, list_take, write_take, copy_write_take}
  ));
`endif

  for (genvar p = 0; p < PORTS; p++) begin : g_port_checks
`ifndef SYNTHESIS
    a_creq_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      creq_valid[p] && !creq_ready[p] && !(table_read_request[p] && creq[p].charge_valid
          && !queue_room[HOST_W'(creq[p].charge_host)]) |=> creq_valid[p] && $stable(
        creq[p]
    ));
`endif
  end

  if (!NEAR) begin : g_far_ports
`ifndef SYNTHESIS
    a_far_no_table_traffic :
    assert property (@(posedge clk) disable iff (!rst_n)
      (creq_valid & ~(PORTS'(1) << MIGRATE_PORT)) == '0);
`endif
  end

endmodule

// Near-memory model for the list lines

module tb_epoch_memory
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic     [CFG.near_chans-1:0] creq_valid,
    output logic     [CFG.near_chans-1:0] creq_ready,
    input  gx_creq_t [CFG.near_chans-1:0] creq,
    output logic     [CFG.near_chans-1:0] cres_valid,
    output gx_cres_t [CFG.near_chans-1:0] cres
);

  localparam int NN = CFG.near_chans;
  localparam int REGIONS = 3;

  typedef struct {
    bit write;
    int chan;
    longint key;
    int region;
    gx_creq_t request;
    longint land_at;
    longint respond_at;
    longint accepted_at;
    bit landed;
    bit error;
  } operation_t;

  // Knobs set by the bench
  int ready_percent = 70;
  int latency_min = 3;
  int latency_max = 60;
  int ack_extra_max = 20;
  int slow_ack_percent = 0;
  int slow_ack_cycles = 600;
  int slow_read_percent = 0;
  int slow_read_cycles = 1000;
  int foreign_percent = 5;
  int inject_write_errors = 0;
  int inject_read_errors = 0;
  int inject_region = -1;
  longint region_base[REGIONS];
  int region_lines[REGIONS];

  // Results read by the bench
  int failures = 0;
  int reads[REGIONS];
  int writes[REGIONS];
  int errors_sent = 0;
  int overtakes = 0;
  int slow_acks = 0;
  int slow_reads = 0;

  operation_t operations[$];
  logic [GX_DATA_W-1:0] storage[longint];
  bit attempted[longint];
  int writes_open[longint];
  int reads_open[longint];
  longint cycle = 0;

  function automatic void fail(string message);
    failures++;
    $error("memory: %s", message);
  endfunction

  // Map a channel address back to its list line
  function automatic int find_region(int chan, logic [GX_CADDR_W-1:0] caddr, output int line);
    for (int r = 0; r < REGIONS; r++) begin
      longint offset = longint'(caddr) - (region_base[r] << 6);
      if (offset >= 0 && offset * NN + longint'(chan) < longint'(region_lines[r])) begin
        line = int'(offset * NN + longint'(chan));
        return r;
      end
    end
    line = -1;
    return -1;
  endfunction

  function automatic bit idle();
    return operations.size() == 0;
  endfunction

  function automatic void accept(int chan, gx_creq_t request);
    operation_t operation;
    int line;
    operation.chan = chan;
    operation.key = (longint'(chan) << 40) | longint'(request.caddr);
    operation.request = request;
    operation.write = request.kind == GX_CLS_LIST_WRITE;
    operation.landed = 1'b0;
    operation.error = 1'b0;
    operation.accepted_at = cycle;
    if (request.unit != GX_SRC_EPOCH) fail($sformatf("request from unit %0d", request.unit));
    if (request.kind != GX_CLS_LIST_WRITE && request.kind != GX_CLS_LIST_READ) begin
      fail($sformatf("request of kind %0d", request.kind));
    end
    if (request.charge_valid) fail("list request charged to a host");
    operation.region = find_region(chan, request.caddr, line);
    if (operation.region < 0) begin
      fail($sformatf("channel %0d address %h outside every list region", chan, request.caddr));
    end

    // Check the ordering the design promises
    if (operation.write) begin
      if (writes_open.exists(operation.key) && writes_open[operation.key] > 0) begin
        fail($sformatf(
             "second write of line %h on channel %0d while one is open", request.caddr, chan));
      end
      if (reads_open.exists(operation.key) && reads_open[operation.key] > 0) begin
        fail($sformatf("write of line %h on channel %0d while a read is open", request.caddr, chan
             ));
      end
      writes_open[operation.key] = writes_open.exists(operation.key) ?
          writes_open[operation.key] + 1 : 1;
      attempted[operation.key] = 1'b1;
      if (operation.region >= 0) writes[operation.region]++;
      operation.land_at = cycle + longint'($urandom_range(latency_max, latency_min));
      operation.respond_at = operation.land_at + longint'($urandom_range(ack_extra_max, 0));
      if ($urandom_range(99) < slow_ack_percent) begin
        operation.respond_at += longint'(slow_ack_cycles);
        slow_acks++;
      end
      if (inject_write_errors > 0 && (inject_region < 0 || inject_region == operation.region)) begin
        inject_write_errors--;
        operation.error = 1'b1;
      end
    end else begin
      if (writes_open.exists(operation.key) && writes_open[operation.key] > 0) begin
        fail($sformatf("read of line %h on channel %0d while its write is open", request.caddr, chan
             ));
      end
      if (!attempted.exists(operation.key)) begin
        fail($sformatf("read of line %h on channel %0d never written", request.caddr, chan));
      end
      reads_open[operation.key] = reads_open.exists(operation.key) ? reads_open[operation.key] + 1 :
          1;
      if (operation.region >= 0) reads[operation.region]++;
      operation.land_at = cycle;
      operation.respond_at = cycle + longint'($urandom_range(latency_max, latency_min));
      if ($urandom_range(99) < slow_read_percent) begin
        operation.respond_at += longint'(slow_read_cycles);
        slow_reads++;
      end
      if (inject_read_errors > 0 && (inject_region < 0 || inject_region == operation.region)) begin
        inject_read_errors--;
        operation.error = 1'b1;
      end
    end
    operations.push_back(operation);
  endfunction

  // Serve the channels
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      operations.delete();
      writes_open.delete();
      reads_open.delete();
      creq_ready <= '0;
      cres_valid <= '0;
      cres <= '0;
    end else begin
      bit [NN-1:0] responded;
      gx_cres_t response[NN];

      // Take requests
      for (int n = 0; n < NN; n++) begin
        if (creq_valid[n] && creq_ready[n]) accept(n, creq[n]);
      end

      // Land writes, which may happen long before their response
      foreach (operations[i]) begin
        if (operations[i].write && !operations[i].landed && cycle >= operations[i].land_at) begin
          operations[i].landed = 1'b1;
          if (!operations[i].error) begin
            storage[operations[i].key] = operations[i].request.data;
          end
        end
      end

      // Respond, one per channel, in whatever order the times fall
      responded = '0;
      for (int i = 0; i < operations.size(); i++) begin
        automatic operation_t operation = operations[i];
        if (!responded[operation.chan] && cycle >= operation.respond_at) begin
          gx_cres_t result;
          result = '0;
          result.kind = operation.request.kind;
          result.unit = GX_SRC_EPOCH;
          result.source = operation.request.source;
          result.status = operation.error ? GX_CRES_ERROR : GX_CRES_OKAY;
          if (operation.write) begin
            writes_open[operation.key]--;
          end else begin
            reads_open[operation.key]--;
            if (storage.exists(operation.key)) begin
              result.data = storage[operation.key];
            end
            if (operation.error) begin
              result.data = {16{$urandom()}};
            end
            foreach (operations[j]) begin
              if (operations[j].write && operations[j].accepted_at < operation.accepted_at) begin
                overtakes++;
                break;
              end
            end
          end
          if (operation.error) errors_sent++;
          responded[operation.chan] = 1'b1;
          response[operation.chan]  = result;
          operations.delete(i);
          i--;
        end
      end

      // Send traffic of other units on idle cycles
      for (int n = 0; n < NN; n++) begin
        if (!responded[n] && $urandom_range(99) < foreign_percent) begin
          gx_cres_t result;
          result = '0;
          result.unit = ($urandom_range(1) == 0) ? GX_SRC_WALKER : GX_SRC_MIGRATE;
          result.kind = gx_ckind_e'($urandom_range(5));
          result.source = 10'($urandom());
          result.status = gx_cstatus_e'($urandom_range(2));
          result.data = {16{$urandom()}};
          responded[n] = 1'b1;
          response[n] = result;
        end
      end

      for (int n = 0; n < NN; n++) begin
        cres_valid[n] <= responded[n];
        cres[n] <= responded[n] ? response[n] : '0;
        creq_ready[n] <= $urandom_range(99) < ready_percent;
      end
    end
  end

  // Check the handshake
  for (genvar n = 0; n < NN; n++) begin : g_protocol
    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      creq_valid[n] && !creq_ready[n] |=> creq_valid[n] && $stable(
        creq[n]
    ));
  end

endmodule

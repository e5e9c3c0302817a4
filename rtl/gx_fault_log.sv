// Fault log

module gx_fault_log
  import gx_pkg::*;
#(
    parameter int unsigned SOURCES = 2,
    parameter int unsigned DEPTH   = 32,
    parameter int unsigned LOST_W  = 16,
    // Flags of faults that a unit dropped before its report
    parameter int unsigned DROPPED = 1
) (
    input logic clk,
    input logic rst_n,

    // Reports, one per source and cycle
    input logic      [SOURCES-1:0] arrive_valid,
    input gx_fault_t [SOURCES-1:0] arrive_fault,
    input logic      [DROPPED-1:0] dropped,

    // Log head
    output logic head_valid,
    output gx_fault_t head,
    input logic pop,
    output logic [$clog2(DEPTH+1)-1:0] count,

    // Lost faults, less lost_taken in the cycle it is given
    output logic [LOST_W-1:0] lost_count,
    input  logic [LOST_W-1:0] lost_taken
);

  localparam int unsigned INDEX_W = ($clog2(SOURCES) > 0) ? $clog2(SOURCES) : 1;
  localparam int unsigned NUMBER_W = $clog2(SOURCES + DROPPED + 1);
  localparam int unsigned SUM_W = LOST_W + NUMBER_W + 1;
  localparam logic [SUM_W-1:0] LOST_LIMIT = SUM_W'({LOST_W{1'b1}});

  logic [SOURCES-1:0] buffer_valid;
  gx_fault_t buffer_fault[SOURCES];
  logic [SOURCES-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic grant_valid;
  logic [SOURCES-1:0] drain;
  logic [SOURCES-1:0] lost;
  logic [SOURCES-1:0] lost_seen;
  logic [DROPPED-1:0] dropped_seen;
  logic [NUMBER_W-1:0] lost_number;
  logic [NUMBER_W-1:0] lost_added;
  logic [SUM_W-1:0] lost_sum;
  logic push;
  logic push_ready;
  gx_fault_t push_fault;

  // Drain the buffers in turn
  gx_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(buffer_valid),
      .advance(push),
      .grant(grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign push  = grant_valid && push_ready;
  assign drain = push ? grant : '0;

  // Select the granted buffer
  // The one-hot grant drives the mux, so a source count that is not a power
  // of two has no read past the last buffer.
  always_comb begin
    push_fault = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (grant[source]) begin
        push_fault = buffer_fault[source];
      end
    end
  end

  // Fill the buffers
  // A buffer that empties into the log in this cycle takes a new report, so
  // one source can report every cycle while the log has room.
  assign lost = arrive_valid & buffer_valid & ~drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_valid <= '0;
    end else begin
      buffer_valid <= arrive_valid | (buffer_valid & ~drain);
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (arrive_valid[source] && !lost[source]) begin
        buffer_fault[source] <= arrive_fault[source];
      end
    end
  end

  gx_fifo #(
      .T(gx_fault_t),
      .DEPTH(DEPTH)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push),
      .push_ready(push_ready),
      .push_data(push_fault),
      .pop_valid(head_valid),
      .pop_ready(pop),
      .pop_data(head),
      .count(count)
  );

  // Count lost faults
  // The loss vector and its population count each take a register stage, so
  // the saturating counter stays off the paths from the sources.
  always_comb begin
    lost_number = '0;
    for (int source = 0; source < SOURCES; source++) begin
      lost_number += NUMBER_W'(lost_seen[source]);
    end
    for (int flag = 0; flag < DROPPED; flag++) begin
      lost_number += NUMBER_W'(dropped_seen[flag]);
    end
  end

  assign lost_sum = SUM_W'(lost_count) - SUM_W'(lost_taken) + SUM_W'(lost_added);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_seen <= '0;
      dropped_seen <= '0;
      lost_added <= '0;
      lost_count <= '0;
    end else begin
      lost_seen <= lost;
      dropped_seen <= dropped;
      lost_added <= lost_number;
      lost_count <= (lost_sum > LOST_LIMIT) ? '1 : LOST_W'(lost_sum);
    end
  end

`ifndef SYNTHESIS
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({arrive_valid, dropped, pop}));

  a_push_from_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> buffer_valid[grant_index]);

  a_lost_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (lost & ~buffer_valid) == '0);

  a_pop_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  a_taken_within_count :
  assert property (@(posedge clk) disable iff (!rst_n) lost_taken <= lost_count);
`endif

endmodule

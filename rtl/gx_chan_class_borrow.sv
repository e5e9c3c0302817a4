// Channel copies on borrowed pool trackers

module gx_chan_class_borrow
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // Copy read issued on a pool tracker
    input logic                             read_borrow,
    input logic [gx_log2(CFG.trackers)-1:0] read_tracker,
    input logic [          GX_SOURCE_W-3:0] read_source,

    // Copy write issued on a pool tracker
    input logic                                     write_borrow,
    input logic         [gx_log2(CFG.trackers)-1:0] write_tracker,
    input gx_ckind_e                                write_kind,
    input gx_src_unit_e                             write_unit,
    input logic         [          GX_SOURCE_W-3:0] write_source,

    // Record of a borrowed read response
    input  logic         [gx_log2(CFG.trackers)-1:0] r_id,
    output gx_ckind_e                                r_kind,
    output gx_src_unit_e                             r_unit,
    output logic         [          GX_SOURCE_W-3:0] r_source,

    // Write responses of borrowed trackers, sent one at a time
    input  logic                                                                          b_valid,
    input  logic         [                                     gx_log2(CFG.trackers)-1:0] b_id,
    input  logic                                                                          b_error,
    output logic                                                                          b_pending,
    output logic         [gx_log2(CFG.trackers-CFG.table_trackers-CFG.copy_trackers)-1:0] b_pick,
    input  logic                                                                          b_send,
    output gx_ckind_e                                                                     b_kind,
    output gx_src_unit_e                                                                  b_unit,
    output logic         [                                               GX_SOURCE_W-3:0] b_source,
    output logic                                                                          b_failed
);

  localparam int unsigned TRACKER_W = gx_log2(CFG.trackers);
  localparam int unsigned POOL = CFG.trackers - CFG.table_trackers - CFG.copy_trackers;
  localparam int unsigned BORROW_W = gx_log2(POOL);
  localparam int unsigned BORROW_GROUP = 16;
  localparam int unsigned BORROW_GROUP_W = 4;
  localparam int unsigned BORROW_GROUPS = (POOL + BORROW_GROUP - 1) / BORROW_GROUP;
  localparam int unsigned SOURCE_W = GX_SOURCE_W - 2;

  typedef struct packed {
    gx_ckind_e kind;
    gx_src_unit_e unit;
    logic [SOURCE_W-1:0] source;
  } class_info_t;

  class_info_t borrow_info[POOL];
  logic [POOL-1:0] borrow_b_done;
  logic [POOL-1:0] borrow_b_failed;
  logic [2**BORROW_W-1:0] borrow_b_failed_lookup;
  logic [POOL-1:0] borrow_b_left;
  logic [BORROW_GROUPS-1:0] borrow_group_any;
  logic [BORROW_GROUPS-1:0][BORROW_GROUP_W-1:0] borrow_group_pick;
  logic [BORROW_W-1:0] borrow_b_next;

  // Pick the next borrowed write response a cycle ahead
  // A priority search over every pool tracker and the response fields behind
  // it do not fit one cycle, so the pick is registered. The response being
  // sent is left out of the search, and one found this cycle waits a cycle.
  always_comb begin
    borrow_b_left = borrow_b_done;
    if (b_send) begin
      borrow_b_left[b_pick] = 1'b0;
    end
    for (int g = 0; g < BORROW_GROUPS; g++) begin
      borrow_group_any[g]  = 1'b0;
      borrow_group_pick[g] = '0;
      for (int i = BORROW_GROUP - 1; i >= 0; i--) begin
        if (g * BORROW_GROUP + i < POOL && borrow_b_left[g*BORROW_GROUP+i]) begin
          borrow_group_any[g]  = 1'b1;
          borrow_group_pick[g] = BORROW_GROUP_W'(i);
        end
      end
    end
    borrow_b_next = '0;
    for (int g = BORROW_GROUPS - 1; g >= 0; g--) begin
      if (borrow_group_any[g]) begin
        borrow_b_next = BORROW_W'(g * BORROW_GROUP + int'(borrow_group_pick[g]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_pending <= 1'b0;
      b_pick <= '0;
    end else begin
      b_pending <= (borrow_b_left != '0);
      b_pick <= borrow_b_next;
    end
  end

  // Mark write responses until they are sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      borrow_b_done   <= '0;
      borrow_b_failed <= '0;
    end else begin
      for (int t = 0; t < POOL; t++) begin
        if (b_valid && b_id == TRACKER_W'(t)) begin
          borrow_b_done[t]   <= 1'b1;
          borrow_b_failed[t] <= b_error;
        end else if (b_send && b_pick == BORROW_W'(t)) begin
          borrow_b_done[t] <= 1'b0;
        end
      end
    end
  end

  // Record each copy on its pool tracker
  always_ff @(posedge clk) begin
    for (int t = 0; t < POOL; t++) begin
      if (read_borrow && read_tracker == TRACKER_W'(t)) begin
        borrow_info[t] <= '{kind: GX_CLS_COPY_READ, unit: GX_SRC_MIGRATE, source: read_source};
      end else if (write_borrow && write_tracker == TRACKER_W'(t)) begin
        borrow_info[t] <= '{kind: write_kind, unit: write_unit, source: write_source};
      end
    end
  end

  // Pad the failure marks to the index range
  assign borrow_b_failed_lookup = (2 ** BORROW_W)'(borrow_b_failed);

  // Read the records of both responses
  assign r_kind = borrow_info[BORROW_W'(r_id)].kind;
  assign r_unit = borrow_info[BORROW_W'(r_id)].unit;
  assign r_source = borrow_info[BORROW_W'(r_id)].source;
  assign b_kind = borrow_info[b_pick].kind;
  assign b_unit = borrow_info[b_pick].unit;
  assign b_source = borrow_info[b_pick].source;
  assign b_failed = borrow_b_failed_lookup[b_pick];

`ifndef SYNTHESIS
  a_borrow_pick_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_pending |-> 32'(b_pick) < POOL && borrow_b_done[b_pick]);

  a_borrow_b_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_valid |-> 32'(b_id) < POOL && !borrow_b_done[BORROW_W'(b_id)]);

  a_send_pending :
  assert property (@(posedge clk) disable iff (!rst_n) b_send |-> b_pending);

  a_borrow_one_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    (read_borrow |-> 32'(read_tracker) < POOL) and (write_borrow |-> 32'(write_tracker) < POOL)
    and !(read_borrow && write_borrow && read_tracker == write_tracker));
`endif

endmodule

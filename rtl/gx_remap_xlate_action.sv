// Remap translation action

module gx_remap_xlate_action
  import gx_pkg::*;
  import gx_remap_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // Operation from the way-select stage
    input logic xlate_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The action depends on a few fields of the operation.
    input gx_rop_t xlate_op,
    // verilator lint_on UNUSEDSIGNAL
    input logic xlate_hit,
    input logic xlate_victim_found,
    input logic xlate_set_locked,
    input logic [CFG.mshrs-1:0] xlate_mshr_match,
    input logic xlate_same_line,

    // Miss state
    input logic [CFG.mshrs-1:0] mshr_valid,
    input logic alloc_valid,
    input logic [GX_MSHR_W-1:0] alloc_index,
    input logic [CFG.hosts-1:0] can_alloc_host,
    input logic [CFG.hosts-1:0] park_nonempty,

    // Write-back buffer
    input logic [CFG.writebacks-1:0] buffer_newest,

    // Decision
    output gx_xlate_action_e action,
    output logic [GX_MSHR_W-1:0] match_index,
    output logic fill_locked
);

  localparam int unsigned MSHRS = CFG.mshrs;
  localparam int unsigned HOST_INDEX_W = (CFG.hosts > 1) ? $clog2(CFG.hosts) : 1;
  localparam int unsigned BUFFER_INDEX_W = $clog2(CFG.writebacks);

  // Index of a host field, which is as wide as the largest build
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [HOST_INDEX_W-1:0] host_index(logic [GX_HOST_W-1:0] host);
    return host[HOST_INDEX_W-1:0];
  endfunction

  function automatic logic [BUFFER_INDEX_W-1:0] buffer_index(logic [GX_WB_W-1:0] buffer);
    return buffer[BUFFER_INDEX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic host_op;
  logic lookup_op;
  logic replay;
  logic [MSHRS-1:0] match_vector;
  logic previous_match;
  logic matched;
  logic host_parked;
  logic can_alloc;
  logic previous_alloc;
  logic [GX_MSHR_W-1:0] previous_alloc_index;

  assign host_op = rop_is_host(xlate_op.kind);
  assign lookup_op = rop_is_lookup(xlate_op.kind);
  assign replay = (xlate_op.source == GX_RSRC_REPLAY);

  // Join an open miss on the same line
  // The miss allocated by the previous operation is not yet in the match
  // vector that the way-select stage computed, so it is bypassed here.
  always_comb begin
    match_vector = xlate_mshr_match & mshr_valid;
    previous_match = previous_alloc && xlate_same_line;
    matched = (match_vector != '0) || previous_match;
    match_index = previous_alloc_index;
    if (!previous_match) begin
      match_index = '0;
      for (int index = 0; index < MSHRS; index++) begin
        if (match_vector[index]) begin
          match_index = GX_MSHR_W'(index);
        end
      end
    end
  end

  assign host_parked = park_nonempty[host_index(xlate_op.host)];
  assign can_alloc = alloc_valid && (!host_op || can_alloc_host[host_index(xlate_op.host)]);

  assign fill_locked = xlate_op.kind == GX_ROP_FILL && !xlate_op.error && !xlate_victim_found
      && xlate_set_locked;

  // Decide what the operation does
  always_comb begin
    action = GX_ACT_NONE;
    if (xlate_valid) begin
      case (xlate_op.kind)
        GX_ROP_READ, GX_ROP_WRITE, GX_ROP_INSTALL, GX_ROP_COMMIT, GX_ROP_ABORT, GX_ROP_VISIT: begin
          if (replay) begin
            action = xlate_op.error ? GX_ACT_ERROR : GX_ACT_EXECUTE;
          end else if (host_op && xlate_op.source == GX_RSRC_NEW && host_parked) begin
            action = GX_ACT_PARK;
          end else if (matched) begin
            action = GX_ACT_JOIN;
          end else if (xlate_hit) begin
            action = GX_ACT_EXECUTE;
          end else if (can_alloc) begin
            action = GX_ACT_ALLOC;
          end else if (xlate_op.source == GX_RSRC_PARK) begin
            action = GX_ACT_STAY;
          end else begin
            action = GX_ACT_PARK;
          end
        end
        GX_ROP_TOKEN: action = GX_ACT_TOKEN;
        GX_ROP_FILL: begin
          // A set whose every way holds a locked line can never take the
          // fill, so its waiting operations fail as on a failed table read.
          if (xlate_op.error || fill_locked) begin
            action = GX_ACT_FILL_ERROR;
          end else if (xlate_victim_found) begin
            action = GX_ACT_INSTALL;
          end else begin
            action = GX_ACT_BOUNCE;
          end
        end
        GX_ROP_RELOCK: begin
          // A newer write-back of the line makes this copy stale, and an open
          // miss on the line takes its data from this buffer entry.
          if (!buffer_newest[buffer_index(xlate_op.buffer)] || (!xlate_hit && matched)) begin
            action = GX_ACT_SKIP;
          end else if (xlate_hit) begin
            action = GX_ACT_LOCK;
          end else if (xlate_victim_found) begin
            action = GX_ACT_INSTALL;
          end else if (xlate_set_locked) begin
            // Drop the line when every way is locked, because it can never
            // be put back. Every later miss in the set fails, so the stale
            // copy in memory is never used.
            action = GX_ACT_SKIP;
          end else begin
            action = GX_ACT_BOUNCE;
          end
        end
        default: action = GX_ACT_NONE;
      endcase
    end
  end

  // Remember the miss allocated last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_alloc <= 1'b0;
      previous_alloc_index <= '0;
    end else begin
      previous_alloc <= (action == GX_ACT_ALLOC);
      previous_alloc_index <= alloc_index;
    end
  end

`ifndef SYNTHESIS
  a_replay_hits :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_valid && replay && !xlate_op.error && lookup_op |-> xlate_hit);

  a_fill_misses :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_valid && xlate_op.kind == GX_ROP_FILL && !xlate_op.error |-> !xlate_hit);

  a_migration_never_parks :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_valid && !host_op && lookup_op |-> action != GX_ACT_PARK);

  a_every_kind_acts :
  assert property (@(posedge clk) disable iff (!rst_n) xlate_valid |-> action != GX_ACT_NONE);
`endif

endmodule

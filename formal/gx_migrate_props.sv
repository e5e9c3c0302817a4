// Copy state checks of a migration slot

module gx_migrate_props
  import gx_pkg::*;
#(
    parameter int unsigned LINES = GX_LINES_PER_PAGE,
    parameter int unsigned COUNT_W = GX_LINE_W + 1,
    parameter int unsigned OUTSTANDING_W = GX_LINE_W + 2,
    parameter int unsigned CREDIT_W = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [2:0] state,
    input logic active,
    input logic aborted,
    input logic [LINES-1:0] copying,
    input logic [LINES-1:0] copied,
    input logic [COUNT_W-1:0] next_line,
    input logic [COUNT_W-1:0] unreserved,
    input logic [CREDIT_W-1:0] credit,
    input logic [OUTSTANDING_W-1:0] tokens_out,
    input logic [OUTSTANDING_W-1:0] writes_out
);

  // Slot states, as gx_migrate_slot encodes them
  localparam logic [2:0] SLOT_FREE = 3'd0;
  localparam logic [2:0] SLOT_FRAME = 3'd1;
  localparam logic [2:0] SLOT_INSTALL = 3'd2;
  localparam logic [2:0] SLOT_COPY = 3'd3;
  localparam logic [2:0] SLOT_COMMIT = 3'd4;
  localparam logic [2:0] SLOT_ABORT = 3'd5;
  localparam logic [2:0] SLOT_DRAIN = 3'd6;

  logic [LINES-1:0] issued;
  logic [COUNT_W+1:0] reserved;
  logic [OUTSTANDING_W:0] in_flight;
  logic [COUNT_W-1:0] copying_count;
  logic counted;

  // Lines below the next token
  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      issued[line] = 32'(next_line) > line;
    end
    reserved = (COUNT_W + 2)'(unreserved) + (COUNT_W + 2)'(credit) + (COUNT_W + 2)'(next_line);
    in_flight = (OUTSTANDING_W + 1)'(tokens_out) + (OUTSTANDING_W + 1)'(writes_out);
    copying_count = COUNT_W'($countones(copying));
    counted = state != SLOT_FREE;
  end

`ifndef SYNTHESIS
  // Count the copy cycles and commits checked
  longint unsigned copy_cycles;
  int unsigned commits;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      copy_cycles += 64'(state == SLOT_COPY);
      commits += 32'(state == SLOT_COMMIT && $past(state) != SLOT_COMMIT);
    end
  end

  final begin
    $display("gx_migrate_props: %m checked %0d copy cycles and %0d commits", copy_cycles, commits);
  end
`endif

  // Check the copy state
  p_state_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      state inside {SLOT_FREE, SLOT_FRAME, SLOT_INSTALL, SLOT_COPY, SLOT_COMMIT, SLOT_ABORT,
                    SLOT_DRAIN});

  p_active_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      active == (state inside {SLOT_COPY, SLOT_COMMIT, SLOT_ABORT}));

  p_copy_state_once :
  assert property (@(posedge clk) disable iff (!rst_n) !counted || (copying & copied) == '0);

  p_copy_state_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      !counted || ((copying | copied) & ~issued) == '0);

  p_next_line_range :
  assert property (@(posedge clk) disable iff (!rst_n) !counted || 32'(next_line) <= LINES);

  p_reserved_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      !counted || (aborted ? 32'(reserved) <= LINES : 32'(reserved) == LINES));

  p_copying_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != SLOT_COPY || 32'(copying_count) <= 32'(in_flight));

  p_not_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state inside {SLOT_FRAME, SLOT_INSTALL}) || (next_line == '0 && credit == '0
      && tokens_out == '0 && writes_out == '0 && copying == '0 && copied == '0));

  p_commit_all_copied :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != SLOT_COMMIT || (copied == '1 && copying == '0 && 32'(next_line) == LINES
      && credit == '0 && tokens_out == '0 && writes_out == '0));

  p_drain_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != SLOT_DRAIN || (credit == '0 && tokens_out == '0 && writes_out == '0));

endmodule

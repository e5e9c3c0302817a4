// Remap line write queue

module gx_remap_write_queue
  import gx_pkg::*;
  import gx_remap_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Line change of the translation stage
    input logic push_valid,
    input gx_line_write_t push_line,

    // Head written to the RAMs
    input logic pop,

    // Queued lines, oldest first
    output logic [DEPTH-1:0] line_valid,
    output gx_line_write_t [DEPTH-1:0] lines
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] push_index;

  if (DEPTH < 2) begin : g_depth_check
    $error("gx_remap_write_queue: DEPTH must be at least 2");
  end

  assign count = COUNT_W'($countones(line_valid));
  assign push_index = count - COUNT_W'(pop);

  // Shift towards the head on a pop and append behind the last line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= '0;
    end else begin
      for (int index = 0; index < DEPTH; index++) begin
        logic shifted;
        shifted = (pop && index + 1 < DEPTH) ? line_valid[(index+1)%DEPTH] : line_valid[index];
        if (pop && index == DEPTH - 1) begin
          shifted = 1'b0;
        end
        line_valid[index] <= shifted || (push_valid && COUNT_W'(index) == push_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < DEPTH; index++) begin
      if (push_valid && COUNT_W'(index) == push_index) begin
        lines[index] <= push_line;
      end else if (pop && index + 1 < DEPTH) begin
        lines[index] <= lines[(index+1)%DEPTH];
      end
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> 32'(push_index) < DEPTH);

  a_pop_queued :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> line_valid[0]);

  a_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ((line_valid + 1'b1) & line_valid) == '0);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_valid, pop}));
`endif

endmodule

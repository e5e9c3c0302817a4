// Flop-based FIFO

module gx_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    output logic push_ready,
    input T push_data,
    output logic pop_valid,
    input logic pop_ready,
    output T pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);

  T storage[DEPTH];
  logic [INDEX_W-1:0] read_index;
  logic [INDEX_W-1:0] write_index;
  logic [COUNT_W-1:0] count_next;
  logic push_fire;
  logic pop_fire;

  if (DEPTH < 1) begin : g_depth_check
    $error("gx_fifo: DEPTH must be at least 1");
  end

  // Handshakes
  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;
  assign pop_valid = (count != '0);

  // Occupancy
  always_comb begin
    count_next = count;
    if (push_fire && !pop_fire) begin
      count_next = count + COUNT_W'(1);
    end else if (pop_fire && !push_fire) begin
      count_next = count - COUNT_W'(1);
    end
  end

  // Pointers, count and registered not-full flag
  // push_ready is low in reset and for the first cycle after it, so nothing is
  // accepted before the FIFO is out of reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index <= '0;
      write_index <= '0;
      count <= '0;
      push_ready <= 1'b0;
    end else begin
      if (push_fire) begin
        write_index <= (write_index == LAST_INDEX) ? '0 : write_index + INDEX_W'(1);
      end
      if (pop_fire) begin
        read_index <= (read_index == LAST_INDEX) ? '0 : read_index + INDEX_W'(1);
      end
      count <= count_next;
      push_ready <= (count_next != FULL_COUNT);
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push_fire && write_index == INDEX_W'(i)) begin
        storage[i] <= push_data;
      end
    end
  end

  // Read the head
  // The mux covers only the DEPTH entries, so a depth that is not a power of
  // two has no read past the end of the array.
  always_comb begin
    pop_data = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (read_index == INDEX_W'(i)) begin
        pop_data = storage[i];
      end
    end
  end

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (count == FULL_COUNT) |-> !push_ready);

  logic pop_stalled;
  assign pop_stalled = pop_valid && !pop_ready;

  a_pop_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pop_stalled |=> pop_valid);

  a_pop_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pop_stalled |=> $stable(pop_data));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_valid, pop_ready}));
`endif

endmodule

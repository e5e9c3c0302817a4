// Two-port RAM, one read and one write

module gx_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WRITE_EN_W = 1
) (
    input logic clk,
    input logic read_enable,
    input logic [$clog2(DEPTH)-1:0] read_address,
    output logic [WIDTH-1:0] read_data,
    input logic [WRITE_EN_W-1:0] write_enable,
    input logic [$clog2(DEPTH)-1:0] write_address,
    input logic [WIDTH-1:0] write_data
);

  localparam int unsigned SLICE_W = WIDTH / WRITE_EN_W;

  // The array and read_data start unknown and are never reset. No caller may
  // depend on their contents before they are written.
  logic [WIDTH-1:0] memory[DEPTH];

  if (DEPTH < 2) begin : g_depth_check
    $error("gx_ram_1r1w: DEPTH must be at least 2");
  end
  if (WRITE_EN_W < 1 || WIDTH % WRITE_EN_W != 0) begin : g_slice_check
    $error("gx_ram_1r1w: WIDTH must be a multiple of WRITE_EN_W");
  end

  // Write enabled slices
  always_ff @(posedge clk) begin
    for (int slice = 0; slice < WRITE_EN_W; slice++) begin
      if (write_enable[slice]) begin
        memory[write_address][slice*SLICE_W+:SLICE_W] <= write_data[slice*SLICE_W+:SLICE_W];
      end
    end
  end

  // A read of the address written in the same cycle returns the old data.
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= memory[read_address];
    end
  end

`ifndef SYNTHESIS
  a_read_address_in_range :
  assert property (@(posedge clk) read_enable |-> 32'(read_address) < DEPTH);

  a_write_address_in_range :
  assert property (@(posedge clk) write_enable != '0 |-> 32'(write_address) < DEPTH);

  a_read_known :
  assert property (@(posedge clk) read_enable |-> !$isunknown(read_address));

  a_write_known :
  assert property (@(posedge clk) write_enable != '0 |-> !$isunknown(write_address));
`endif

endmodule

// Single-port RAM

module gx_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input logic clk,
    input logic enable,
    input logic write,
    input logic [$clog2(DEPTH)-1:0] address,
    input logic [WIDTH-1:0] write_data,
    output logic [WIDTH-1:0] read_data
);

  // The array and read_data start unknown and are never reset. No caller may
  // depend on their contents before they are written.
  logic [WIDTH-1:0] memory[DEPTH];

  if (DEPTH < 2) begin : g_depth_check
    $error("gx_ram_1p: DEPTH must be at least 2");
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        memory[address] <= write_data;
      end else begin
        read_data <= memory[address];
      end
    end
  end

`ifndef SYNTHESIS
  a_address_in_range :
  assert property (@(posedge clk) enable |-> 32'(address) < DEPTH);

  a_control_known :
  assert property (@(posedge clk) enable |-> !$isunknown({write, address}));
`endif

endmodule

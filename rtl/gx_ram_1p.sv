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

  // Build arrays above this size from the PDK's macros where GX_RAM_MACROS is
  // defined, as in the synthesis file list
  localparam int unsigned MACRO_MIN_BITS = 4096;

`ifdef GX_RAM_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif
  localparam bit MACROS = MACRO_BUILD && WIDTH * DEPTH > MACRO_MIN_BITS;

`ifdef SYNTHESIS
  localparam bit IDLE_UNKNOWN = 1'b0;
`else
  localparam bit IDLE_UNKNOWN = 1'b1;
`endif

  if (DEPTH < 2) begin : g_depth_check
    $error("gx_ram_1p: DEPTH must be at least 2");
  end

  if (MACROS) begin : g_macro
    gx_ram_1p_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk(clk),
        .enable(enable),
        .write(write),
        .address(address),
        .write_data(write_data),
        .read_data(read_data)
    );
  end else begin : g_flops
    // The array and read_data start unknown and are never reset. No caller may
    // depend on their contents before they are written.
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write) begin
        memory[address] <= write_data;
      end
    end

    // Read, or make the output unknown in simulation
    // The output is valid only in the cycle after a read. Outside synthesis it
    // goes to x after every other cycle, so a user that relies on a held
    // output fails its tests. Synthesis keeps the held output.
    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_data <= memory[address];
      end else if (IDLE_UNKNOWN) begin
        read_data <= 'x;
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

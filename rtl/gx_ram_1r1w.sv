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
    $error("gx_ram_1r1w: DEPTH must be at least 2");
  end
  if (WRITE_EN_W < 1 || WIDTH % WRITE_EN_W != 0) begin : g_slice_check
    $error("gx_ram_1r1w: WIDTH must be a multiple of WRITE_EN_W");
  end

  if (MACROS) begin : g_macro
    gx_ram_1r1w_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .WRITE_EN_W(WRITE_EN_W)
    ) u_macro (
        .clk(clk),
        .read_enable(read_enable),
        .read_address(read_address),
        .read_data(read_data),
        .write_enable(write_enable),
        .write_address(write_address),
        .write_data(write_data)
    );
  end else begin : g_flops
    // The array and read_data start unknown and are never reset. No caller may
    // depend on their contents before they are written.
    logic [WIDTH-1:0] memory[DEPTH];

    // Write enabled slices
    always_ff @(posedge clk) begin
      for (int slice = 0; slice < WRITE_EN_W; slice++) begin
        if (write_enable[slice]) begin
          memory[write_address][slice*SLICE_W+:SLICE_W] <= write_data[slice*SLICE_W+:SLICE_W];
        end
      end
    end

    // Read, or make the output unknown in simulation
    // The output is valid only in the cycle after a read. Outside synthesis it
    // goes to x after every other cycle, so a user that relies on a held
    // output fails its tests. Synthesis keeps the held output.
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory[read_address];
      end else if (IDLE_UNKNOWN) begin
        read_data <= 'x;
      end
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

  // The macros leave a read of the word being written undefined
  a_no_read_of_write :
  assert property (@(posedge clk)
    read_enable && write_enable != '0 |-> read_address != write_address)
  else $error("read of address %0d in the cycle of its write", read_address);
`endif

endmodule

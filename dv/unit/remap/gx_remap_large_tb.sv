// Remap bank testbench on the large build

`timescale 1ns / 1ps

module gx_remap_large_tb;

  gx_remap_tb #(.LARGE(1'b1)) u_tb ();

endmodule

// Free stack reduced to its push room, for the deferred-free proof

module gx_free_stack
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned LIST = 0,
    parameter int unsigned LIST_W = 2,
    parameter int unsigned LINE_W = 27,
    parameter int unsigned TAG_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic init,
    input logic [GX_COUNT_W-1:0] bump_start,
    input logic [GX_COUNT_W-1:0] bump_span,
    input logic stop,

    input  logic                  push_valid,
    input  logic [GX_FRAME_W-1:0] push_frame,
    output logic                  push_room,

    output logic                  pop_valid,
    input  logic                  pop_ready,
    output logic [GX_FRAME_W-1:0] pop_frame,

    output logic                 spill_valid,
    input  logic                 spill_ready,
    output logic [   LINE_W-1:0] spill_line,
    output logic [GX_DATA_W-1:0] spill_data,
    output logic                 fill_valid,
    input  logic                 fill_ready,
    output logic [   LINE_W-1:0] fill_line,
    output logic [    TAG_W-1:0] fill_tag,

    input logic [CFG.near_chans:0]                lane_valid,
    input logic [CFG.near_chans:0][   LIST_W-1:0] lane_list,
    input logic [CFG.near_chans:0]                lane_error,
    input logic [CFG.near_chans:0][GX_DATA_W-1:0] lane_data,

    output logic [GX_COUNT_W-1:0] free_count
);

  // Leave the room to the proof
  // The room is left undriven, so it takes any value in every cycle.
  logic room;

  assign push_room = room;
  assign pop_valid = 1'b0;
  assign pop_frame = '0;
  assign spill_valid = 1'b0;
  assign spill_line = '0;
  assign spill_data = '0;
  assign fill_valid = 1'b0;
  assign fill_line = '0;
  assign fill_tag = '0;
  assign free_count = '0;

endmodule

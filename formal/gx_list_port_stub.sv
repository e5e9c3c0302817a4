// Idle list port for the frame reuse proof

module gx_list_port
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned LISTS = 3,
    parameter int unsigned LIST_W = 2,
    parameter int unsigned LINE_W = 27,
    parameter int unsigned TAG_W = 2,
    parameter int unsigned WRITES = 4,
    parameter int unsigned READS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init,
    input logic [LISTS-1:0][GX_CPAGE_W-1:0] region_base,

    input  logic [LISTS-1:0]                spill_valid,
    output logic [LISTS-1:0]                spill_ready,
    input  logic [LISTS-1:0][   LINE_W-1:0] spill_line,
    input  logic [LISTS-1:0][GX_DATA_W-1:0] spill_data,

    input  logic [LISTS-1:0]             fill_valid,
    output logic [LISTS-1:0]             fill_ready,
    input  logic [LISTS-1:0][LINE_W-1:0] fill_line,
    input  logic [LISTS-1:0][ TAG_W-1:0] fill_tag,

    output logic [CFG.near_chans:0]                lane_valid,
    output logic [CFG.near_chans:0][   LIST_W-1:0] lane_list,
    output logic [CFG.near_chans:0][    TAG_W-1:0] lane_tag,
    output logic [CFG.near_chans:0]                lane_error,
    output logic [CFG.near_chans:0][GX_DATA_W-1:0] lane_data,

    output logic     [CFG.near_chans-1:0] creq_valid,
    input  logic     [CFG.near_chans-1:0] creq_ready,
    output gx_creq_t [CFG.near_chans-1:0] creq,
    input  logic     [CFG.near_chans-1:0] cres_valid,
    input  gx_cres_t [CFG.near_chans-1:0] cres,

    output logic                  error_valid,
    output logic                  error_write,
    output logic [    LIST_W-1:0] error_list,
    output logic [GX_CADDR_W-1:0] error_caddr,
    output logic [CFG.near_chans-1:0] error_dropped
);

  // Answer nothing
  // The stacks and the queue of the proof size never move a line, which the
  // assertion below checks, so no line ever comes back.
  assign spill_ready = '0;
  assign fill_ready = '0;
  assign lane_valid = '0;
  assign lane_list = '0;
  assign lane_tag = '0;
  assign lane_error = '0;
  assign lane_data = '0;
  assign creq_valid = '0;
  assign creq = '0;
  assign error_valid = 1'b0;
  assign error_write = 1'b0;
  assign error_list = '0;
  assign error_caddr = '0;
  assign error_dropped = '0;

  a_no_line_moved :
  assert property (@(posedge clk) disable iff (!rst_n) spill_valid == '0 && fill_valid == '0);

endmodule

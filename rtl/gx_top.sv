// Groix-MTC top level

module gx_top
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter type host_req_t = gx_host_req_t,
    parameter type host_rsp_t = gx_host_rsp_t,
    parameter type axi_req_t = gx_axi_req_t,
    parameter type axi_rsp_t = gx_axi_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Host ports
    input  logic      [CFG.hosts-1:0] host_req_valid,
    input  host_req_t [CFG.hosts-1:0] host_req,
    output logic      [CFG.hosts-1:0] host_req_credit,
    output logic      [CFG.hosts-1:0] host_rsp_valid,
    output host_rsp_t [CFG.hosts-1:0] host_rsp,
    input  logic      [CFG.hosts-1:0] host_rsp_credit,
    input  logic      [CFG.hosts-1:0] flush_req,
    output logic      [CFG.hosts-1:0] flush_done,

    // Memory channels
    output axi_req_t [CFG.near_chans-1:0] near_axi_req,
    input  axi_rsp_t [CFG.near_chans-1:0] near_axi_rsp,
    output axi_req_t [ CFG.far_chans-1:0] far_axi_req,
    input  axi_rsp_t [ CFG.far_chans-1:0] far_axi_rsp,

    // Control
    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);

endmodule

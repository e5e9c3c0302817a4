// Test top of the odd configuration

module gx_top_odd
  import gx_pkg::*;
  import gx_tb_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host ports
    input  logic         [GX_TB_CFG_ODD.hosts-1:0] host_req_valid,
    input  gx_host_req_t [GX_TB_CFG_ODD.hosts-1:0] host_req,
    output logic         [GX_TB_CFG_ODD.hosts-1:0] host_req_credit,
    output logic         [GX_TB_CFG_ODD.hosts-1:0] host_rsp_valid,
    output gx_host_rsp_t [GX_TB_CFG_ODD.hosts-1:0] host_rsp,
    input  logic         [GX_TB_CFG_ODD.hosts-1:0] host_rsp_credit,
    input  logic         [GX_TB_CFG_ODD.hosts-1:0] flush_req,
    output logic         [GX_TB_CFG_ODD.hosts-1:0] flush_done,

    // Memory channels
    output gx_axi_req_t [GX_TB_CFG_ODD.near_chans-1:0] near_axi_req,
    input  gx_axi_rsp_t [GX_TB_CFG_ODD.near_chans-1:0] near_axi_rsp,
    output gx_axi_req_t [ GX_TB_CFG_ODD.far_chans-1:0] far_axi_req,
    input  gx_axi_rsp_t [ GX_TB_CFG_ODD.far_chans-1:0] far_axi_rsp,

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

  gx_top #(
      .CFG(GX_TB_CFG_ODD)
  ) u_top (
      .clk(clk),
      .rst_n(rst_n),
      .host_req_valid(host_req_valid),
      .host_req(host_req),
      .host_req_credit(host_req_credit),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp(host_rsp),
      .host_rsp_credit(host_rsp_credit),
      .flush_req(flush_req),
      .flush_done(flush_done),
      .near_axi_req(near_axi_req),
      .near_axi_rsp(near_axi_rsp),
      .far_axi_req(far_axi_req),
      .far_axi_rsp(far_axi_rsp),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

endmodule

// Remap line quotas

module gx_remap_quota
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The unit reads only the line quota of each host.
    input gx_regs_t regs,
    // verilator lint_on UNUSEDSIGNAL
    input logic invalidate,

    // Line installed over a victim way
    input logic install,
    input logic [GX_HOST_W-1:0] install_host,
    input logic victim_valid,
    input logic [GX_HOST_W-1:0] victim_owner,

    output logic [CFG.hosts-1:0] at_quota,
    output logic [CFG.hosts-1:0] over_quota
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned LINES = CFG.sets * CFG.ways;
  localparam int unsigned COUNT_W = $clog2(LINES + 1);

  logic [HOSTS-1:0][COUNT_W-1:0] line_count;

  // Lines held by each host
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_count <= '0;
    end else if (invalidate) begin
      line_count <= '0;
    end else if (install) begin
      for (int host = 0; host < HOSTS; host++) begin
        line_count[host] <= line_count[host]
            + COUNT_W'(install_host == GX_HOST_W'(host))
            - COUNT_W'(victim_valid && victim_owner == GX_HOST_W'(host));
      end
    end
  end

  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      at_quota[host] = (regs.host[host].line_quota != '0)
          && (32'(line_count[host]) >= 32'(regs.host[host].line_quota));
      over_quota[host] = (regs.host[host].line_quota != '0)
          && (32'(line_count[host]) > 32'(regs.host[host].line_quota));
    end
  end

`ifndef SYNTHESIS
  for (genvar host = 0; host < HOSTS; host++) begin : g_count_checks
    a_count_within_cache :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(line_count[host]) <= LINES);
  end
`endif

endmodule

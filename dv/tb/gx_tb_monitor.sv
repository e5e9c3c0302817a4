// Latency monitors

module gx_tb_monitor
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic         [                   CFG.hosts-1:0] host_req_valid,
    input gx_host_req_t [                   CFG.hosts-1:0] host_req,
    input logic         [                   CFG.hosts-1:0] host_rsp_valid,
    input gx_host_rsp_t [                   CFG.hosts-1:0] host_rsp,
    input gx_axi_req_t  [CFG.near_chans+CFG.far_chans-1:0] axi_req,
    input gx_axi_rsp_t  [CFG.near_chans+CFG.far_chans-1:0] axi_rsp
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned CHANNELS = CFG.near_chans + CFG.far_chans;
  localparam int unsigned HIT_PATH_LIMIT = 12;
  localparam int unsigned RESPONSE_PATH_LIMIT = 4;

  typedef struct {
    int unsigned host;
    int unsigned tag;
    gx_op_e op;
    caddr_t caddr;
    longint unsigned cycle;
  } waiting_t;

  // Checks are armed by tests that keep the block idle around each request
  bit check_hit_path;
  bit check_response_path;

  // Results
  int unsigned hit_samples;
  int unsigned hit_worst;
  int unsigned response_samples;
  int unsigned response_worst;

  waiting_t waiting[CHANNELS][$];
  waiting_t issued[CHANNELS][GX_TAGS];
  bit issued_valid[CHANNELS][GX_TAGS];
  longint unsigned beat_cycle[HOSTS][GX_TAGS];
  bit beat_seen[HOSTS][GX_TAGS];
  logic [CHANNELS-1:0] last_ar_valid;
  logic [CHANNELS-1:0] last_aw_valid;
  logic [CHANNELS-1:0] last_ar_ready;
  logic [CHANNELS-1:0] last_aw_ready;
  longint unsigned now;

  function automatic void clear();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      waiting[channel].delete();
      for (int id = 0; id < GX_TAGS; id++) issued_valid[channel][id] = 1'b0;
    end
    for (int host = 0; host < HOSTS; host++) begin
      for (int tag = 0; tag < GX_TAGS; tag++) beat_seen[host][tag] = 1'b0;
    end
  endfunction

  // Match a new AR or AW to the oldest request that expects it
  function automatic void match_issue(int unsigned channel, gx_op_e op, gx_axi_ax_t ax);
    caddr_t caddr = caddr_t'(ax.addr >> GX_LINE_OFFSET_W);
    for (int index = 0; index < waiting[channel].size(); index++) begin
      waiting_t entry = waiting[channel][index];
      int unsigned latency;
      if (entry.caddr != caddr || entry.op != op) continue;
      latency = int'(now - entry.cycle);
      waiting[channel].delete(index);
      issued[channel][ax.id] = entry;
      issued_valid[channel][ax.id] = 1'b1;
      if (check_hit_path) begin
        hit_samples++;
        if (latency > hit_worst) hit_worst = latency;
        void'(expect_true(
            latency <= HIT_PATH_LIMIT,
            $sformatf(
                "host %0d tag %0d: %0d cycles from request to %s, limit %0d",
                entry.host,
                entry.tag,
                latency,
                op == GX_OP_READ ? "AR" : "AW",
                HIT_PATH_LIMIT)
        ));
      end
      return;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear();
      last_ar_valid <= '0;
      last_aw_valid <= '0;
      last_ar_ready <= '0;
      last_aw_ready <= '0;
    end else begin
      now++;

      // Requests whose line the model can place
      for (int host = 0; host < HOSTS; host++) begin
        location_t where;
        if (host_req_valid[host] === 1'b1 && model != null && model.locate(
                host, host_req[host].line_addr, where
            )) begin
          waiting[where.channel].push_back('{host, 32'(host_req[host].tag), host_req[host].op,
                                           where.caddr, now});
          if (waiting[where.channel].size() > 4096) void'(waiting[where.channel].pop_front());
        end
      end

      // First cycle of each AR and AW
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (axi_req[channel].ar_valid === 1'b1 &&
            (!last_ar_valid[channel] || last_ar_ready[channel])) begin
          match_issue(channel, GX_OP_READ, axi_req[channel].ar);
        end
        if (axi_req[channel].aw_valid === 1'b1 &&
            (!last_aw_valid[channel] || last_aw_ready[channel])) begin
          match_issue(channel, GX_OP_WRITE, axi_req[channel].aw);
        end

        // Read beats of matched requests
        if (axi_rsp[channel].r_valid === 1'b1 && axi_req[channel].r_ready === 1'b1 &&
            issued_valid[channel][axi_rsp[channel].r.id]) begin
          automatic waiting_t entry = issued[channel][axi_rsp[channel].r.id];
          issued_valid[channel][axi_rsp[channel].r.id] = 1'b0;
          beat_cycle[entry.host][entry.tag] = now;
          beat_seen[entry.host][entry.tag] = 1'b1;
        end
        if (axi_rsp[channel].b_valid === 1'b1 && axi_req[channel].b_ready === 1'b1) begin
          issued_valid[channel][axi_rsp[channel].b.id] = 1'b0;
        end
        last_ar_valid[channel] <= axi_req[channel].ar_valid === 1'b1;
        last_aw_valid[channel] <= axi_req[channel].aw_valid === 1'b1;
        last_ar_ready[channel] <= axi_rsp[channel].ar_ready === 1'b1;
        last_aw_ready[channel] <= axi_rsp[channel].aw_ready === 1'b1;
      end

      // Host responses to reads whose beat was seen
      for (int host = 0; host < HOSTS; host++) begin
        if (host_rsp_valid[host] === 1'b1 && beat_seen[host][host_rsp[host].tag]) begin
          automatic int unsigned latency = int'(now - beat_cycle[host][host_rsp[host].tag]);
          beat_seen[host][host_rsp[host].tag] = 1'b0;
          if (check_response_path) begin
            response_samples++;
            if (latency > response_worst) response_worst = latency;
            void'(expect_true(
                latency <= RESPONSE_PATH_LIMIT,
                $sformatf(
                    "host %0d tag %0d: %0d cycles from R beat to response, limit %0d",
                    host,
                    host_rsp[host].tag,
                    latency,
                    RESPONSE_PATH_LIMIT)
            ));
          end
        end
      end
    end
  end

endmodule

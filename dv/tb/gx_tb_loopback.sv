// Loopback stand-in for the block

// Takes the ports of the block and sends host h straight to channel h mod channels at its
// line address, so the agents, memory models and scoreboard can be tested without the RTL.
module gx_tb_loopback
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = gx_tb_pkg::TB_CFG
) (
    input logic clk,
    input logic rst_n,

    input  logic         [CFG.hosts-1:0] host_req_valid,
    input  gx_host_req_t [CFG.hosts-1:0] host_req,
    output logic         [CFG.hosts-1:0] host_req_credit,
    output logic         [CFG.hosts-1:0] host_rsp_valid,
    output gx_host_rsp_t [CFG.hosts-1:0] host_rsp,
    input  logic         [CFG.hosts-1:0] host_rsp_credit,
    input  logic         [CFG.hosts-1:0] flush_req,
    output logic         [CFG.hosts-1:0] flush_done,

    output gx_axi_req_t [CFG.near_chans-1:0] near_axi_req,
    input  gx_axi_rsp_t [CFG.near_chans-1:0] near_axi_rsp,
    output gx_axi_req_t [ CFG.far_chans-1:0] far_axi_req,
    input  gx_axi_rsp_t [ CFG.far_chans-1:0] far_axi_rsp,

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

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned CHANNELS = CFG.near_chans + CFG.far_chans;
  localparam int unsigned QUEUE_DEPTH = 16;

  typedef struct {
    logic valid;
    int unsigned host;
    logic [GX_TAG_W-1:0] tag;
    gx_op_e op;
    logic [GX_CADDR_W-1:0] caddr;
  } tracker_t;

  typedef struct {
    gx_op_e op;
    logic [GX_TAG_W-1:0] tag;
    gx_status_e status;
    logic [GX_DATA_W-1:0] data;
  } response_t;

  gx_host_req_t ingress[HOSTS][$];
  response_t egress[HOSTS][$];
  bit tag_busy[HOSTS][GX_TAGS];
  int unsigned host_credits[HOSTS];
  int unsigned credits_owed[HOSTS];
  int unsigned rsp_credits[HOSTS];
  int unsigned in_memory[HOSTS];
  bit was_flushing[HOSTS];
  tracker_t trackers[CHANNELS][GX_TAGS];
  int unsigned next_host[CHANNELS];
  gx_axi_req_t axi_req[CHANNELS];
  gx_axi_rsp_t axi_rsp[CHANNELS];
  bit first_cycle;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : gen_channel
    if (channel < CFG.near_chans) begin : gen_near
      assign near_axi_req[channel] = axi_req[channel];
      assign axi_rsp[channel] = near_axi_rsp[channel];
    end else begin : gen_far
      assign far_axi_req[channel-CFG.near_chans] = axi_req[channel];
      assign axi_rsp[channel] = far_axi_rsp[channel-CFG.near_chans];
    end
  end

  // Control port answers every access with an error
  logic control_ready;
  assign prdata = '0;
  assign pslverr = psel && penable;
  assign pready = control_ready;
  assign irq = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) control_ready <= 1'b0;
    else control_ready <= 1'b1;
  end

  function automatic bit line_busy(int unsigned channel, logic [GX_CADDR_W-1:0] caddr);
    for (int id = 0; id < GX_TAGS; id++) begin
      if (trackers[channel][id].valid && trackers[channel][id].caddr == caddr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int free_id(int unsigned channel);
    for (int id = 0; id < GX_TAGS; id++) if (!trackers[channel][id].valid) return id;
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int host = 0; host < HOSTS; host++) begin
        ingress[host].delete();
        egress[host].delete();
        for (int tag = 0; tag < GX_TAGS; tag++) tag_busy[host][tag] = 1'b0;
        host_credits[host] = 0;
        credits_owed[host] = QUEUE_DEPTH;
        rsp_credits[host] = 0;
        in_memory[host] = 0;
        was_flushing[host] = 1'b0;
      end
      for (int channel = 0; channel < CHANNELS; channel++) begin
        for (int id = 0; id < GX_TAGS; id++) trackers[channel][id].valid = 1'b0;
        next_host[channel] = 0;
        axi_req[channel] <= '0;
      end
      host_req_credit <= '0;
      host_rsp_valid <= '0;
      host_rsp <= '0;
      flush_done <= '0;
      first_cycle = 1'b1;
    end else begin
      gx_axi_req_t next_axi[CHANNELS];
      for (int channel = 0; channel < CHANNELS; channel++) next_axi[channel] = axi_req[channel];

      // Accept responses and retire trackers
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (axi_req[channel].ar_valid && axi_rsp[channel].ar_ready) next_axi[channel].ar_valid = 0;
        if (axi_req[channel].aw_valid && axi_rsp[channel].aw_ready) next_axi[channel].aw_valid = 0;
        if (axi_req[channel].w_valid && axi_rsp[channel].w_ready) next_axi[channel].w_valid = 0;
        if (axi_rsp[channel].r_valid && axi_req[channel].r_ready) begin
          automatic tracker_t entry = trackers[channel][axi_rsp[channel].r.id];
          automatic bit ok = axi_rsp[channel].r.resp == GX_AXI_RESP_OKAY;
          trackers[channel][axi_rsp[channel].r.id].valid = 1'b0;
          in_memory[entry.host]--;
          if (!flush_req[entry.host]) begin
            egress[entry.host].push_back('{GX_OP_READ, entry.tag,
                                         ok ? GX_STATUS_OKAY : GX_STATUS_MEM_ERROR,
                                         ok ? axi_rsp[channel].r.data : '0});
          end else begin
            tag_busy[entry.host][entry.tag] = 1'b0;
          end
        end
        if (axi_rsp[channel].b_valid && axi_req[channel].b_ready) begin
          automatic tracker_t entry = trackers[channel][axi_rsp[channel].b.id];
          automatic bit ok = axi_rsp[channel].b.resp == GX_AXI_RESP_OKAY;
          trackers[channel][axi_rsp[channel].b.id].valid = 1'b0;
          in_memory[entry.host]--;
          if (!flush_req[entry.host]) begin
            egress[entry.host].push_back('{GX_OP_WRITE, entry.tag,
                                         ok ? GX_STATUS_OKAY : GX_STATUS_MEM_ERROR, '0});
          end else begin
            tag_busy[entry.host][entry.tag] = 1'b0;
          end
        end
      end

      for (int host = 0; host < HOSTS; host++) begin
        // Restart credits when a flush ends
        if (was_flushing[host] && !flush_req[host]) begin
          host_credits[host] = 0;
          credits_owed[host] = QUEUE_DEPTH;
          rsp_credits[host]  = 0;
        end
        if (flush_req[host]) begin
          while (egress[host].size() > 0) begin
            tag_busy[host][egress[host][0].tag] = 1'b0;
            void'(egress[host].pop_front());
          end
        end
        was_flushing[host] = flush_req[host];

        // Take a request, or drop it
        if (host_rsp_credit[host] && !flush_req[host]) rsp_credits[host]++;
        if (host_req_valid[host] && !first_cycle) begin
          if (flush_req[host] || host_credits[host] == 0) begin
            // dropped without a credit
          end else begin
            host_credits[host]--;
            if (tag_busy[host][host_req[host].tag]) begin
              credits_owed[host]++;
            end else begin
              tag_busy[host][host_req[host].tag] = 1'b1;
              ingress[host].push_back(host_req[host]);
            end
          end
        end
      end

      // Issue one head per channel, one line at a time
      for (int channel = 0; channel < CHANNELS; channel++) begin
        for (int step = 0; step < HOSTS; step++) begin
          automatic int host = (next_host[channel] + step) % HOSTS;
          gx_host_req_t head;
          logic [GX_CADDR_W-1:0] caddr;
          int id;
          if (host % CHANNELS != channel || ingress[host].size() == 0) continue;
          head = ingress[host][0];
          caddr = GX_CADDR_W'(head.line_addr);
          id = free_id(channel);
          if (id < 0 || line_busy(channel, caddr)) continue;
          if (head.op == GX_OP_READ && next_axi[channel].ar_valid) continue;
          if (head.op == GX_OP_WRITE && (next_axi[channel].aw_valid || next_axi[channel].w_valid))
            continue;
          void'(ingress[host].pop_front());
          credits_owed[host]++;
          in_memory[host]++;
          trackers[channel][id] = '{1'b1, host, head.tag, head.op, caddr};
          if (head.op == GX_OP_READ) begin
            next_axi[channel].ar_valid = 1'b1;
            next_axi[channel].ar = '0;
            next_axi[channel].ar.id = GX_AXI_ID_W'(id);
            next_axi[channel].ar.addr = {caddr, 6'd0};
            next_axi[channel].ar.size = GX_AXI_SIZE_64B;
            next_axi[channel].ar.burst = GX_AXI_BURST_INCR;
          end else begin
            next_axi[channel].aw_valid = 1'b1;
            next_axi[channel].aw = '0;
            next_axi[channel].aw.id = GX_AXI_ID_W'(id);
            next_axi[channel].aw.addr = {caddr, 6'd0};
            next_axi[channel].aw.size = GX_AXI_SIZE_64B;
            next_axi[channel].aw.burst = GX_AXI_BURST_INCR;
            next_axi[channel].w_valid = 1'b1;
            next_axi[channel].w = '{head.data, head.strb, 1'b1};
          end
          next_host[channel] = (host + 1) % HOSTS;
          break;
        end
        next_axi[channel].r_ready = 1'b1;
        next_axi[channel].b_ready = 1'b1;
        axi_req[channel] <= next_axi[channel];
      end

      // Return credits and send responses, one each per cycle
      for (int host = 0; host < HOSTS; host++) begin
        host_req_credit[host] <= 1'b0;
        host_rsp_valid[host]  <= 1'b0;
        if (!first_cycle && !flush_req[host] && credits_owed[host] > 0) begin
          credits_owed[host]--;
          host_credits[host]++;
          host_req_credit[host] <= 1'b1;
        end
        if (!flush_req[host] && rsp_credits[host] > 0 && egress[host].size() > 0) begin
          automatic response_t item = egress[host].pop_front();
          rsp_credits[host]--;
          tag_busy[host][item.tag] = 1'b0;
          host_rsp_valid[host] <= 1'b1;
          host_rsp[host] <= '{item.op, item.tag, item.status, item.data};
        end
        flush_done[host] <= flush_req[host] && ingress[host].size() == 0 && in_memory[host] == 0
            && egress[host].size() == 0;
      end
      first_cycle = 1'b0;
    end
  end

endmodule

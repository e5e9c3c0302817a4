// Host port checks of responses and read data, for simulation

module gx_port_props
  import gx_pkg::*;
#(
    parameter int unsigned HOSTS = 2,
    parameter int unsigned BANKS = 4
) (
    input logic clk,
    input logic rst_n,

    // Host ports
    input logic         [HOSTS-1:0] host_req_valid,
    input gx_host_req_t [HOSTS-1:0] host_req,
    input logic         [HOSTS-1:0] host_req_credit,
    input logic         [HOSTS-1:0] host_rsp_valid,
    input gx_host_rsp_t [HOSTS-1:0] host_rsp,
    input logic         [HOSTS-1:0] host_rsp_credit,
    input logic         [HOSTS-1:0] flush_req,
    input logic         [HOSTS-1:0] flush_done,

    // Decoded requests, in the order the port accepted them
    input logic     [HOSTS-1:0][BANKS-1:0] dreq_valid,
    input logic     [HOSTS-1:0][BANKS-1:0] dreq_ready,
    input gx_dreq_t [HOSTS-1:0]            dreq,

    // Finished migrations
    input logic      mdone_valid,
    input gx_mdone_t mdone
);

`ifndef SYNTHESIS
  typedef struct {
    logic [GX_DATA_W-1:0] data;
    logic [GX_STRB_W-1:0] known;
  } line_t;

  logic [HOSTS-1:0] up;
  logic [HOSTS-1:0][8:0] credits;
  logic [HOSTS-1:0][8:0] rsp_credits;
  logic [HOSTS-1:0][GX_TAGS-1:0] outstanding;
  logic [HOSTS-1:0][GX_TAGS-1:0] request_op;
  logic [HOSTS-1:0] accept;
  logic [HOSTS-1:0] response_matched;
  logic [HOSTS-1:0] response_op_right;
  logic [HOSTS-1:0] response_data_right;
  logic [HOSTS-1:0] response_after_commit;

  // Shadow of each host's lines, by pool page and line
  line_t shadow[HOSTS][logic [GX_POOL_PAGE_W+GX_LINE_W-1:0]];
  gx_wdata_t write_data[HOSTS][GX_TAGS];
  line_t expected[HOSTS][GX_TAGS];
  logic [GX_POOL_PAGE_W+GX_LINE_W-1:0] address[HOSTS][GX_TAGS];
  logic after_commit[HOSTS][GX_TAGS];
  logic committed[HOSTS][logic [GX_POOL_PAGE_W-1:0]];

  // Accept requests as the host sees them
  // A request credit counts in the cycle of its pulse and a response credit
  // from the next cycle. Lowering flush_req starts both from zero. A tag
  // whose response is seen in a cycle is free for a request in that cycle.
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      accept[h] = host_req_valid[h] && up[h] && !flush_req[h]
          && (credits[h] != '0 || host_req_credit[h])
          && (!outstanding[h][host_req[h].tag]
          || (host_rsp_valid[h] && host_rsp[h].tag == host_req[h].tag));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up <= '0;
      credits <= '0;
      rsp_credits <= '0;
      outstanding <= '0;
      request_op <= '0;
    end else begin
      up <= '1;
      for (int h = 0; h < HOSTS; h++) begin
        if (flush_req[h]) begin
          credits[h] <= '0;
          rsp_credits[h] <= '0;
        end else begin
          credits[h] <= credits[h] + 9'(host_req_credit[h])
              - 9'(host_req_valid[h] && up[h] && (credits[h] != '0 || host_req_credit[h]));
          rsp_credits[h] <= rsp_credits[h] + 9'(host_rsp_credit[h]) - 9'(host_rsp_valid[h]);
        end
        if (flush_req[h] && flush_done[h]) begin
          outstanding[h] <= '0;
        end else begin
          if (host_rsp_valid[h]) begin
            outstanding[h][host_rsp[h].tag] <= 1'b0;
          end
          if (accept[h]) begin
            outstanding[h][host_req[h].tag] <= 1'b1;
            request_op[h][host_req[h].tag]  <= host_req[h].op;
          end
        end
      end
    end
  end

  // Keep the shadow in the order the port accepted requests
  // The decoder keeps that order, so writes land and reads take their
  // expected data as they leave it. A failed write leaves its line unknown.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < HOSTS; h++) begin
        shadow[h].delete();
        committed[h].delete();
      end
    end else begin
      if (mdone_valid && mdone.status == GX_MDONE_COMMITTED && 32'(mdone.host) < HOSTS) begin
        committed[mdone.host][mdone.page] = 1'b1;
      end
      for (int h = 0; h < HOSTS; h++) begin
        logic [GX_TAG_W-1:0] tag;
        logic [GX_POOL_PAGE_W+GX_LINE_W-1:0] key;
        if (accept[h] && host_req[h].op == GX_OP_WRITE) begin
          write_data[h][host_req[h].tag] = '{strb: host_req[h].strb, data: host_req[h].data};
        end
        if ((dreq_valid[h] & dreq_ready[h]) != '0) begin
          tag = dreq[h].tag;
          key = {dreq[h].page, dreq[h].line};
          address[h][tag] = key;
          if (!shadow[h].exists(key)) begin
            shadow[h][key] = '{data: '0, known: '0};
          end
          if (dreq[h].op == GX_OP_WRITE) begin
            for (int i = 0; i < GX_STRB_W; i++) begin
              if (write_data[h][tag].strb[i]) begin
                shadow[h][key].data[8*i+:8] = write_data[h][tag].data[8*i+:8];
                shadow[h][key].known[i] = 1'b1;
              end
            end
          end else begin
            expected[h][tag] = shadow[h][key];
            after_commit[h][tag] = committed[h].exists(dreq[h].page);
          end
        end
        if (host_rsp_valid[h] && host_rsp[h].op == GX_OP_WRITE
            && host_rsp[h].status == GX_STATUS_MEM_ERROR) begin
          key = address[h][host_rsp[h].tag];
          shadow[h][key].known = '0;
          for (int t = 0; t < GX_TAGS; t++) begin
            if (outstanding[h][t] && !request_op[h][t] && address[h][t] == key) begin
              expected[h][t].known = '0;
            end
          end
        end
      end
    end
  end

  // Compare each response with its request
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      logic [GX_TAG_W-1:0] tag;
      tag = host_rsp[h].tag;
      response_matched[h] = outstanding[h][tag];
      response_op_right[h] = host_rsp[h].op == gx_op_e'(request_op[h][tag]);
      response_data_right[h] = 1'b1;
      response_after_commit[h] = 1'b0;
      if (host_rsp[h].op == GX_OP_READ && host_rsp[h].status == GX_STATUS_OKAY) begin
        response_after_commit[h] = after_commit[h][tag];
        for (int i = 0; i < GX_STRB_W; i++) begin
          if (expected[h][tag].known[i]
              && host_rsp[h].data[8*i+:8] != expected[h][tag].data[8*i+:8]) begin
            response_data_right[h] = 1'b0;
          end
        end
      end
    end
  end

  for (genvar h = 0; h < HOSTS; h++) begin : g_host
    // Every response answers one accepted request, with its tag and op
    a_response_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_rsp_valid[h] |-> response_matched[h] && response_op_right[h]);

    a_response_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_rsp_valid[h] |-> rsp_credits[h] != '0 && !$past(
        flush_req[h]
    ));

    // A read returns the last write of its host to the line
    a_read_last_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_rsp_valid[h] |-> response_data_right[h]);

    c_read_after_commit :
    cover property (@(posedge clk) disable iff (!rst_n)
        host_rsp_valid[h] && response_after_commit[h] && response_data_right[h]);
  end

  // Count what was checked
  int unsigned responses_checked;
  int unsigned reads_after_commit;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < HOSTS; h++) begin
        responses_checked += 32'(host_rsp_valid[h]);
        reads_after_commit += 32'(host_rsp_valid[h] && response_after_commit[h]);
      end
    end
  end

  // Report the checks and any request left without a response
  final begin
    $display("gx_port_props: %0d responses checked, %0d of them reads after a commit",
             responses_checked, reads_after_commit);
    for (int h = 0; h < HOSTS; h++) begin
      if (outstanding[h] != '0 && !flush_req[h]) begin
        $display("gx_port_props: host %0d ends with %0d requests unanswered", h,
                 $countones(outstanding[h]));
      end
    end
  end
`endif

endmodule

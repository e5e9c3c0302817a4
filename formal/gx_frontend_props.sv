// Response bound of a host port, for simulation

module gx_frontend_props
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_FORMAL,
    // Waits of the environment and the bound, as in the proof harness
    parameter int unsigned ROUTE_WAIT = 2,
    parameter int unsigned ANSWER_WAIT = 2,
    parameter int unsigned CREDIT_WAIT = 2,
    parameter int unsigned RESPONSE_BOUND = 15,
    parameter int unsigned TAGS_CHECKED = 2
) (
    input logic clk,
    input logic rst_n,

    // Host side
    input logic         req_valid,
    input gx_host_req_t req,
    input logic         req_credit,
    input logic         flush_req,
    input logic         flush_done,
    input logic         rsp_valid,
    input gx_host_rsp_t rsp,
    input logic         rsp_credit,

    // Bank side and back end
    input logic     [                       CFG.banks-1:0] dreq_valid,
    input logic     [                       CFG.banks-1:0] dreq_ready,
    input gx_dreq_t                                        dreq,
    input logic     [CFG.near_chans+CFG.far_chans-1:0]     cpl_valid,
    input logic     [CFG.near_chans+CFG.far_chans-1:0]     cpl_ready,
    input gx_cpl_t  [CFG.near_chans+CFG.far_chans-1:0]     cpl,
    input logic     [                       CFG.banks-1:0] terr_valid,
    input logic     [                       CFG.banks-1:0] terr_ready,
    input gx_derr_t [                       CFG.banks-1:0] terr
);

`ifndef SYNTHESIS
  localparam int unsigned NC = CFG.near_chans + CFG.far_chans;
  localparam int unsigned BANKS = CFG.banks;
  // The bound was proved at this size only
  localparam bit PROOF_SIZE = CFG.ingress_depth == GX_CFG_FORMAL.ingress_depth &&
      CFG.wdb_entries == GX_CFG_FORMAL.wdb_entries && CFG.rsp_entries == GX_CFG_FORMAL.rsp_entries &&
      NC == GX_CFG_FORMAL.near_chans + GX_CFG_FORMAL.far_chans && BANKS == GX_CFG_FORMAL.banks;

  // Host view of credits and tags
  logic up;
  logic [8:0] credits;
  logic [8:0] rsp_credits;
  logic [GX_TAGS-1:0] outstanding;
  gx_op_e [GX_TAGS-1:0] op;
  logic accept;
  logic [GX_TAG_W:0] outstanding_count;

  // Back-end view
  logic [GX_TAGS-1:0] owed;
  logic [GX_TAGS-1:0] half_seen;
  logic [GX_TAGS-1:0] offered;
  logic [NC-1:0] offer_stuck;
  logic [BANKS-1:0] terr_stuck;
  logic lane_free;
  logic [2:0] answer_wait[GX_TAGS];
  logic [2:0] route_wait;
  logic [2:0] credit_wait;
  logic route_late;
  logic answer_late;
  logic credit_late;
  logic flush_early;
  logic clean;
  logic clean_now;
  logic [GX_TAGS-1:0] watched;

  // Follow the host side as the proof harness does
  assign accept = req_valid && up && !flush_req && (credits != '0 || req_credit)
      && (!outstanding[req.tag] || (rsp_valid && rsp.tag == req.tag));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up <= 1'b0;
      credits <= '0;
      rsp_credits <= '0;
      outstanding <= '0;
      op <= '0;
    end else begin
      up <= 1'b1;
      if (flush_req) begin
        credits <= '0;
        rsp_credits <= '0;
      end else begin
        credits <= credits + 9'(req_credit) - 9'(req_valid && up && (credits != '0 || req_credit));
        rsp_credits <= rsp_credits + 9'(rsp_credit) - 9'(rsp_valid);
      end
      if (flush_req && flush_done) begin
        outstanding <= '0;
      end else begin
        if (rsp_valid) begin
          outstanding[rsp.tag] <= 1'b0;
        end
        if (accept) begin
          outstanding[req.tag] <= 1'b1;
          op[req.tag] <= req.op;
        end
      end
    end
  end

  assign outstanding_count = (GX_TAG_W + 1)'($countones(outstanding));

  // Follow the answers the back end owes
  // Any free lane counts for any answer, which is stricter on the back end
  // than the harness, where only the lane of the answer counts.
  always_comb begin
    offered = '0;
    for (int c = 0; c < NC; c++) begin
      if (cpl_valid[c]) begin
        offered[cpl[c].tag] = 1'b1;
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if (terr_valid[b]) begin
        offered[terr[b].tag] = 1'b1;
      end
    end
    lane_free = (offer_stuck != '1) || (terr_stuck != '1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
      half_seen <= '0;
      offer_stuck <= '0;
      terr_stuck <= '0;
    end else begin
      offer_stuck <= cpl_valid & ~cpl_ready;
      terr_stuck  <= terr_valid & ~terr_ready;
      for (int c = 0; c < NC; c++) begin
        if (cpl_valid[c] && cpl_ready[c]) begin
          if (!cpl[c].pair || half_seen[cpl[c].tag]) begin
            owed[cpl[c].tag] <= 1'b0;
            half_seen[cpl[c].tag] <= 1'b0;
          end else begin
            half_seen[cpl[c].tag] <= 1'b1;
          end
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        if (terr_valid[b] && terr_ready[b]) begin
          owed[terr[b].tag] <= 1'b0;
        end
      end
      if ((dreq_valid & dreq_ready) != '0) begin
        owed[dreq.tag] <= 1'b1;
        half_seen[dreq.tag] <= 1'b0;
      end
    end
  end

  // Time the waits of the environment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_wait <= '0;
      credit_wait <= '0;
      for (int t = 0; t < GX_TAGS; t++) begin
        answer_wait[t] <= '0;
      end
    end else begin
      route_wait <= ((dreq_valid & ~dreq_ready) != '0 && route_wait != '1) ? route_wait + 3'd1 : '0;
      credit_wait <= (rsp_credits == '0 && !flush_req && !rsp_credit && credit_wait != '1)
          ? credit_wait + 3'd1 : '0;
      for (int t = 0; t < GX_TAGS; t++) begin
        if (!owed[t] || offered[t]) begin
          answer_wait[t] <= '0;
        end else if (lane_free && answer_wait[t] != '1) begin
          answer_wait[t] <= answer_wait[t] + 3'd1;
        end
      end
    end
  end

  always_comb begin
    route_late = (dreq_valid & ~dreq_ready) != '0 && 32'(route_wait) + 32'd1 >= ROUTE_WAIT;
    credit_late = rsp_credits == '0 && !flush_req && !rsp_credit && 32'(credit_wait) + 32'd1 >= CREDIT_WAIT;
    answer_late = 1'b0;
    for (int t = 0; t < GX_TAGS; t++) begin
      if (owed[t] && !offered[t] && lane_free && 32'(answer_wait[t]) + 32'd1 >= ANSWER_WAIT) begin
        answer_late = 1'b1;
      end
    end
  end

  // Check only while the environment keeps its waits
  // A late environment, a flush lowered before flush_done or more tags in use
  // than the proof had excuse every request until the port is next empty.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_early <= 1'b0;
    end else begin
      flush_early <= flush_req && !flush_done;
    end
  end

  assign clean_now = clean && !route_late && !answer_late && !credit_late
      && !(flush_early && !flush_req) && 32'(outstanding_count) <= TAGS_CHECKED && PROOF_SIZE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean <= 1'b1;
    end else if (!clean_now) begin
      clean <= outstanding == '0 && !accept;
    end
  end

  // Answer only outstanding tags, once each, with their op
  // A flush lowered before flush_done leaves the host view unknown, so the
  // check stops until the next reset.
  logic exact;
  int unsigned responses_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exact <= 1'b1;
    end else if (flush_early && !flush_req) begin
      exact <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && rsp_valid && exact) begin
      responses_seen <= responses_seen + 1;
    end
  end

  a_response_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !exact) rsp_valid |-> outstanding[rsp.tag]);

  a_response_op :
  assert property (@(posedge clk) disable iff (!rst_n || !exact) rsp_valid |-> rsp.op == op[rsp.tag]);

  for (genvar t = 0; t < GX_TAGS; t++) begin : g_tag
    logic request_seen;
    logic response_seen;

    assign request_seen  = accept && req.tag == GX_TAG_W'(t);
    assign response_seen = rsp_valid && rsp.tag == GX_TAG_W'(t);

    // Answer every request within the bound
    a_response_bound :
    assert property (@(posedge clk) disable iff (!rst_n || flush_req || !clean_now)
        request_seen |-> ##[1:RESPONSE_BOUND] response_seen);
  end

  // Count the requests checked against the bound
  int unsigned responses_checked;
  int unsigned responses_excused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched <= '0;
    end else begin
      if (rsp_valid) begin
        responses_checked <= responses_checked + 32'(watched[rsp.tag] && clean_now);
        responses_excused <= responses_excused + 32'(!(watched[rsp.tag] && clean_now));
        watched[rsp.tag] <= 1'b0;
      end
      if (!clean_now || flush_req) begin
        watched <= '0;
      end else if (accept) begin
        watched[req.tag] <= 1'b1;
      end
    end
  end

  final begin
    $display("gx_frontend_props: %0d responses checked for an outstanding tag and its op",
             responses_seen);
    if (PROOF_SIZE) begin
      $display("gx_frontend_props: %0d responses checked against the bound of %0d cycles, %0d excused",
               responses_checked, RESPONSE_BOUND, responses_excused);
    end
  end
`endif

endmodule

// Proof harness of one response per request in a host's front end

module gx_frontend_formal
  import gx_pkg::*;
#(
    // Tags the host uses, 2 ** TAG_BITS of them
    parameter int unsigned TAG_BITS = 2,
    // Check the response bound, under the waits below
    parameter bit CHECK_BOUND = 1'b0,
    // Cycles within which the bank side takes a request, the back end offers
    // an owed answer on a free lane, and the host gives a response credit when
    // the block holds none
    parameter int unsigned ROUTE_WAIT = 1,
    parameter int unsigned ANSWER_WAIT = 1,
    parameter int unsigned CREDIT_WAIT = 1,
    // Cycles from a request to its response
    parameter int unsigned RESPONSE_BOUND = 10,
    // Give the buffers one row per tag, as in the large and small builds
    parameter bit ROW_PER_TAG = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Host
    input logic                  req_valid,
    input gx_op_e                req_op,
    input logic   [TAG_BITS-1:0] req_tag,
    input logic   [         1:0] req_page,
    input logic                  flush_req,
    input logic                  rsp_credit,

    // Back end
    input logic                              dreq_ready,
    input logic [         1:0]               answer_kind,
    input logic [         1:0]               offer_valid,
    input logic [         1:0][TAG_BITS-1:0] offer_tag,
    input logic [         1:0]               offer_error,
    input logic                              terr_offer,
    input logic [TAG_BITS-1:0]               terr_tag
);

  // Proof sizes, with 256 write-data and read-return entries for the per-tag rows
  function automatic gx_cfg_t proof_config();
    gx_cfg_t config_value;
    config_value = GX_CFG_FORMAL;
    if (ROW_PER_TAG) begin
      config_value.wdb_entries = GX_TAGS;
      config_value.rsp_entries = GX_TAGS;
    end
    return config_value;
  endfunction

  localparam gx_cfg_t CFG = proof_config();
  localparam int unsigned CHANS = CFG.near_chans + CFG.far_chans;
  localparam int unsigned TAGS = 2 ** TAG_BITS;

  // Ways the back end answers a request
  localparam logic [1:0] ANSWER_ONE = 2'd0;
  localparam logic [1:0] ANSWER_PAIR = 2'd1;
  localparam logic [1:0] ANSWER_TABLE_ERROR = 2'd2;

  logic started = 1'b0;
  gx_regs_t regs;

  // Unit ports
  gx_host_req_t req;
  logic req_credit;
  logic flush_done;
  logic ireq_valid;
  logic ireq_ready;
  gx_ireq_t ireq;
  logic [CHANS-1:0] wdb_read_grant;
  gx_wdata_t wdb_read_data;
  logic tag_release_valid;
  logic [GX_TAG_W-1:0] tag_release_tag;
  logic [1:0] ingress_fault_valid;
  gx_fault_t [1:0] ingress_fault;
  logic dreq_valid;
  gx_dreq_t dreq;
  logic rsp_entry_release;
  logic derr_valid;
  gx_derr_t derr;
  logic rsp_valid;
  gx_host_rsp_t rsp;
  logic [CHANS-1:0] cpl_valid;
  gx_cpl_t [CHANS-1:0] cpl;
  logic [CHANS-1:0] cpl_ready;
  logic terr_valid;
  logic terr_ready;
  gx_derr_t terr;

  // Host model of the port, from the specification
  logic up;
  logic [2:0] credits;
  logic [8:0] rsp_credits;
  logic flush_seen_done;
  logic flushed_busy;
  logic present;
  logic has_credit;
  logic accept;
  logic [TAGS-1:0] outstanding;
  gx_op_e [TAGS-1:0] op;
  logic [TAGS-1:0] miss;
  logic [TAGS-1:0] failed;
  logic [TAGS-1:0] routed;
  logic [TAG_BITS-1:0] rsp_tag;
  logic firewall_miss;

  // Back-end model
  logic [TAGS-1:0][1:0] left;
  logic [TAGS-1:0] paired;
  logic [TAGS-1:0] table_error;
  logic [TAG_BITS-1:0] dreq_tag;
  logic [CHANS-1:0] cpl_fire;
  logic terr_fire;
  logic [TAGS-1:0][1:0] taken;
  logic [TAGS-1:0][1:0] offered;

  // Waits of the environment and of each request
  localparam int unsigned WAIT_W = $clog2(RESPONSE_BOUND + 2);
  logic [CHANS-1:0] offer_stuck;
  logic terr_stuck;
  logic [TAGS-1:0] lane_free;
  logic [2:0] route_wait;
  logic [TAGS-1:0][2:0] answer_wait;
  logic [2:0] credit_wait;
  logic [TAGS-1:0][WAIT_W-1:0] age;
  logic [TAGS-1:0] overdue;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk) started ? rst_n : !rst_n);

  // Map HPA pages 0 and 1 to pool pages 6 and 7, page 2 past the pool range
  // and page 3 to no extent
  localparam int unsigned POOL_PAGES = 8;
  localparam int unsigned EXTENT_PAGES = 3;
  localparam int unsigned EXTENT_POOL_PAGE = 6;

  always_comb begin
    regs = '0;
    regs.host[0].pool_base = '0;
    regs.host[0].pool_pages = (GX_POOL_PAGE_W + 1)'(POOL_PAGES);
    regs.host[0].extent[0].base_page = '0;
    regs.host[0].extent[0].page_count = (GX_POOL_PAGE_W + 1)'(EXTENT_PAGES);
    regs.host[0].extent[0].pool_page = GX_POOL_PAGE_W'(EXTENT_POOL_PAGE);
  end

  always_comb begin
    req = '0;
    req.op = req_op;
    req.tag = GX_TAG_W'(req_tag);
    req.line_addr = GX_HLINE_W'({req_page, 6'd0});
    req.strb = '1;
  end

  assign firewall_miss = req_page[1];

  // Follow credits, flush and outstanding tags as the host sees them
  // A request credit counts in the cycle of its pulse and a response credit
  // from the next cycle. Lowering flush_req starts both from zero.
  assign present = req_valid && up;
  assign has_credit = (credits != '0) || req_credit;
  // A tag whose response is seen in this cycle is free for a request in it
  assign accept = present && !flush_req && has_credit
      && (!outstanding[req_tag] || (rsp_valid && rsp_tag == req_tag));
  assign rsp_tag = rsp.tag[TAG_BITS-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up <= 1'b0;
      credits <= '0;
      rsp_credits <= '0;
    end else begin
      up <= 1'b1;
      if (flush_req) begin
        credits <= '0;
        rsp_credits <= '0;
      end else begin
        credits <= credits + 3'(req_credit) - 3'(present && has_credit);
        rsp_credits <= rsp_credits + 9'(rsp_credit) - 9'(rsp_valid);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      op <= '0;
      miss <= '0;
      routed <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (accept && req_tag == TAG_BITS'(t)) begin
          routed[t] <= 1'b0;
        end else if (dreq_valid && dreq_ready && dreq_tag == TAG_BITS'(t)) begin
          routed[t] <= 1'b1;
        end
        if (flush_req && flush_done) begin
          outstanding[t] <= 1'b0;
        end else if (accept && req_tag == TAG_BITS'(t)) begin
          outstanding[t] <= 1'b1;
          op[t] <= req_op;
          miss[t] <= firewall_miss;
        end else if (rsp_valid && rsp_tag == TAG_BITS'(t)) begin
          outstanding[t] <= 1'b0;
        end
      end
    end
  end

  // Lower flush only once it is done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_seen_done <= 1'b0;
      flushed_busy <= 1'b0;
    end else if (!flush_req) begin
      flush_seen_done <= 1'b0;
      flushed_busy <= 1'b0;
    end else begin
      if (flush_done) begin
        flush_seen_done <= 1'b1;
      end
      if (left != '0) begin
        flushed_busy <= 1'b1;
      end
    end
  end

  m_flush_until_done :
  assume property (@(posedge clk) disable iff (!rst_n) flush_req || !$past(
      flush_req
  ) || $past(
      flush_seen_done || flush_done
  ) || !$past(
      rst_n
  ));

  // Give no more than 256 response credits
  m_host_credit_limit :
  assume property (@(posedge clk) disable iff (!rst_n) !rsp_credit || rsp_credits < 9'd255);

  // Answer each request once, as the banks and channels do
  // A request gets one completion, two write halves, or a table-read error.
  // Each offer is held until taken.
  assign dreq_tag = dreq.tag[TAG_BITS-1:0];

  always_comb begin
    for (int c = 0; c < CHANS; c++) begin
      cpl_fire[c] = cpl_valid[c] && cpl_ready[c];
    end
    terr_fire = terr_valid && terr_ready;
    for (int t = 0; t < TAGS; t++) begin
      taken[t]   = '0;
      offered[t] = '0;
      for (int c = 0; c < CHANS; c++) begin
        taken[t] += 2'(cpl_fire[c] && offer_tag[c] == TAG_BITS'(t));
        offered[t] += 2'(offer_valid[c] && offer_tag[c] == TAG_BITS'(t));
      end
      offered[t] += 2'(terr_offer && terr_tag == TAG_BITS'(t));
    end
  end

  for (genvar c = 0; c < CHANS; c++) begin : g_offer
    always_comb begin
      cpl[c] = '0;
      cpl[c].op = op[offer_tag[c]];
      cpl[c].host = '0;
      cpl[c].tag = GX_TAG_W'(offer_tag[c]);
      cpl[c].pair = paired[offer_tag[c]];
      cpl[c].status = offer_error[c] ? GX_STATUS_MEM_ERROR : GX_STATUS_OKAY;
    end

    assign cpl_valid[c] = offer_valid[c];

    m_offer_pending :
    assume property (@(posedge clk) disable iff (!rst_n)
        !offer_valid[c] || (!table_error[offer_tag[c]] && offered[offer_tag[c]] <= left[offer_tag[c]]));

    m_offer_held :
    assume property (@(posedge clk) disable iff (!rst_n) !$past(
        offer_valid[c] && !cpl_ready[c] && rst_n
    ) || (offer_valid[c] && offer_tag[c] == $past(
        offer_tag[c]
    ) && offer_error[c] == $past(
        offer_error[c]
    )));
  end

  always_comb begin
    terr = '0;
    terr.op = op[terr_tag];
    terr.tag = GX_TAG_W'(terr_tag);
  end

  assign terr_valid = terr_offer;

  m_terr_pending :
  assume property (@(posedge clk) disable iff (!rst_n)
      !terr_offer || (table_error[terr_tag] && left[terr_tag] != '0));

  m_terr_held :
  assume property (@(posedge clk) disable iff (!rst_n) !$past(
      terr_offer && !terr_ready && rst_n
  ) || (terr_offer && terr_tag == $past(
      terr_tag
  )));

  m_answer_kind :
  assume property (@(posedge clk) disable iff (!rst_n)
      answer_kind != 2'd3 && (answer_kind != ANSWER_PAIR || dreq.op == GX_OP_WRITE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left <= '0;
      paired <= '0;
      table_error <= '0;
      failed <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (dreq_valid && dreq_ready && dreq_tag == TAG_BITS'(t)) begin
          left[t] <= (answer_kind == ANSWER_PAIR) ? 2'd2 : 2'd1;
          paired[t] <= answer_kind == ANSWER_PAIR;
          table_error[t] <= answer_kind == ANSWER_TABLE_ERROR;
          failed[t] <= 1'b0;
        end else begin
          left[t] <= left[t] - taken[t] - 2'(terr_fire && terr_tag == TAG_BITS'(t));
          for (int c = 0; c < CHANS; c++) begin
            if (cpl_fire[c] && offer_tag[c] == TAG_BITS'(t) && offer_error[c]) begin
              failed[t] <= 1'b1;
            end
          end
          if (terr_fire && terr_tag == TAG_BITS'(t)) begin
            failed[t] <= 1'b1;
          end
        end
      end
    end
  end

  // Keep the bank side, the back end and the host within their waits
  // An owed answer counts only cycles in which a lane could carry it, because
  // a lane holding an offer the egress has not taken is not free to the
  // back end.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_stuck <= '0;
      terr_stuck  <= 1'b0;
    end else begin
      offer_stuck <= offer_valid & ~cpl_ready;
      terr_stuck  <= terr_offer && !terr_ready;
    end
  end

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      lane_free[t] = table_error[t] ? !terr_stuck : (offer_stuck != '1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_wait  <= '0;
      answer_wait <= '0;
      credit_wait <= '0;
    end else begin
      route_wait <= (dreq_valid && !dreq_ready) ? route_wait + 3'd1 : '0;
      for (int t = 0; t < TAGS; t++) begin
        if (left[t] == '0 || offered[t] != '0) begin
          answer_wait[t] <= '0;
        end else if (lane_free[t]) begin
          answer_wait[t] <= answer_wait[t] + 3'd1;
        end
      end
      credit_wait <= (rsp_credits == '0 && !flush_req && !rsp_credit) ? credit_wait + 3'd1 : '0;
    end
  end

  if (CHECK_BOUND) begin : g_waits
    m_route_wait :
    assume property (@(posedge clk) disable iff (!rst_n)
        !dreq_valid || dreq_ready || 32'(route_wait) < ROUTE_WAIT - 1);

    for (genvar t = 0; t < TAGS; t++) begin : g_answer_wait
      m_answer_wait :
      assume property (@(posedge clk) disable iff (!rst_n)
          left[t] == '0 || offered[t] != '0 || !lane_free[t] || 32'(answer_wait[t]) < ANSWER_WAIT - 1);
    end

    m_credit_wait :
    assume property (@(posedge clk) disable iff (!rst_n)
        rsp_credits != '0 || flush_req || rsp_credit || 32'(credit_wait) < CREDIT_WAIT - 1);
  end

  // Age each request from the cycle it was presented
  // A flush may drop the response, so the age stops while flush_req is high.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (accept && req_tag == TAG_BITS'(t)) begin
          age[t] <= WAIT_W'(1);
        end else if (outstanding[t] && !flush_req && !overdue[t]) begin
          age[t] <= age[t] + WAIT_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      overdue[t] = outstanding[t] && 32'(age[t]) > RESPONSE_BOUND;
    end
  end

  // Units of host 0
  gx_host_ingress #(
      .CFG (CFG),
      .HOST(0)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .req(req),
      .req_valid(req_valid),
      .req_credit(req_credit),
      .flush_req(flush_req),
      .flush_done(flush_done),
      .ireq_valid(ireq_valid),
      .ireq_ready(ireq_ready),
      .ireq(ireq),
      .wdb_read_valid('0),
      .wdb_read_index('0),
      .wdb_read_grant(wdb_read_grant),
      .wdb_read_data(wdb_read_data),
      .tag_release_valid(tag_release_valid),
      .tag_release_tag(tag_release_tag),
      .fault_valid(ingress_fault_valid[0]),
      .fault(ingress_fault[0])
  );

  gx_decode #(
      .CFG (CFG),
      .HOST(0)
  ) u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .ireq_valid(ireq_valid),
      .ireq_ready(ireq_ready),
      .ireq(ireq),
      .dreq_valid(dreq_valid),
      .dreq_ready(dreq_ready),
      .dreq(dreq),
      .rsp_entry_release(rsp_entry_release),
      .derr_valid(derr_valid),
      .derr(derr),
      .fault_valid(ingress_fault_valid[1]),
      .fault(ingress_fault[1])
  );

  gx_host_egress #(
      .CFG (CFG),
      .HOST(0)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .rsp_valid(rsp_valid),
      .rsp(rsp),
      .rsp_credit(rsp_credit),
      .flush_req(flush_req),
      .cpl_valid(cpl_valid),
      .cpl(cpl),
      .cpl_ready(cpl_ready),
      .derr_valid(derr_valid),
      .derr(derr),
      .terr_valid(terr_valid),
      .terr_ready(terr_ready),
      .terr(terr),
      .tag_release_valid(tag_release_valid),
      .tag_release_tag(tag_release_tag),
      .rsp_entry_release(rsp_entry_release),
      .fault_valid(),
      .fault()
  );

  // Every response answers one accepted request, with its tag, op and status
  a_response_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_valid || outstanding[rsp_tag]);

  a_response_op :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_valid || rsp.op == op[rsp_tag]);

  a_response_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rsp_valid || rsp.status == (miss[rsp_tag] ? GX_STATUS_ADDR_ERROR :
      failed[rsp_tag] ? GX_STATUS_MEM_ERROR : GX_STATUS_OKAY));

  a_response_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rsp_valid || miss[rsp_tag] || (routed[rsp_tag] && left[rsp_tag] == '0));

  a_response_credit :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_valid || rsp_credits != '0);

  // Answer every request within the bound
  if (CHECK_BOUND) begin : g_bound
    a_response_bound :
    assert property (@(posedge clk) disable iff (!rst_n) overdue == '0);

    // Keep the age of an outstanding request above zero
    // An induction that starts a request at age 0 gives it a cycle past the
    // bound.
    logic [TAGS-1:0] aged;

    always_comb begin
      for (int t = 0; t < TAGS; t++) begin
        aged[t] = !outstanding[t] || age[t] != '0;
      end
    end

    i_aged :
    assert property (@(posedge clk) disable iff (!rst_n) aged == '1);

    c_response_at_bound :
    cover property (@(posedge clk) disable iff (!rst_n)
        rsp_valid && outstanding[rsp_tag] && 32'(age[rsp_tag]) == RESPONSE_BOUND);
  end

  // Report a flush done only once every accepted request has finished
  a_flush_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(flush_req && flush_done) || (left == '0 && !dreq_valid));

  c_pair_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp.op == GX_OP_WRITE && rsp.status == GX_STATUS_MEM_ERROR
      && paired[rsp_tag]);

  c_all_tags :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == '1);

  c_flush_with_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) flush_req && flush_done && flushed_busy);

  // Relate the units to the models, so that the checks above are inductive
  // Every tag the host sees outstanding is in exactly one place of the port,
  // and each place holds what the models say of its tag.
  localparam int unsigned INGRESS_DEPTH = CFG.ingress_depth;
  localparam int unsigned QUEUE_SUM = CFG.rsp_entries + CFG.wdb_entries;
  localparam int unsigned QUEUE_DEPTH = (QUEUE_SUM < GX_TAGS) ? QUEUE_SUM : GX_TAGS;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned PLACE_W = 4;
  localparam int unsigned PAGE_HIGH_W = GX_HLINE_W - GX_LINE_W - 1;
  localparam int unsigned SPAN = (EXTENT_PAGES < POOL_PAGES - EXTENT_POOL_PAGE) ? EXTENT_PAGES :
      POOL_PAGES - EXTENT_POOL_PAGE;

  function automatic logic in_window(int unsigned slot, int unsigned read, int unsigned count,
                                     int unsigned depth);
    int unsigned offset;
    offset = (slot >= read) ? slot - read : slot + depth - read;
    return offset < count;
  endfunction

  // Delay the host side to the cycle in which the ingress sees it
  logic flush_last;
  logic flush_before;
  logic presented_last;
  logic spent_last;
  logic accepted_last;
  logic [TAG_BITS-1:0] accepted_tag;
  logic released_last;
  logic released_write_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_last <= 1'b0;
      flush_before <= 1'b0;
      presented_last <= 1'b0;
      spent_last <= 1'b0;
      accepted_last <= 1'b0;
      accepted_tag <= '0;
      released_last <= 1'b0;
      released_write_last <= 1'b0;
    end else begin
      flush_last <= flush_req && up;
      flush_before <= flush_last;
      presented_last <= present;
      spent_last <= present && has_credit;
      accepted_last <= accept;
      accepted_tag <= req_tag;
      released_last <= tag_release_valid;
      released_write_last <= tag_release_valid && op[tag_release_tag[TAG_BITS-1:0]] == GX_OP_WRITE;
    end
  end

  // Note the slot of each tag in the response queue of the egress
  // Tracking the slot by tag spares the checks a search of the 256 slots of
  // the version with a row per tag.
  logic [TAGS-1:0] queued;
  logic [TAGS-1:0][QUEUE_W-1:0] slot_of;
  logic [TAGS-1:0][QUEUE_W-1:0] rank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued  <= '0;
      slot_of <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (u_egress.push_err && u_egress.err_entry.tag == GX_TAG_W'(t)) begin
          queued[t]  <= 1'b1;
          slot_of[t] <= u_egress.queue_write;
        end else if (u_egress.push_cpl && u_egress.cpl_entry.tag == GX_TAG_W'(t)) begin
          queued[t]  <= 1'b1;
          slot_of[t] <= u_egress.cpl_slot;
        end else if (u_egress.pop && u_egress.head.tag == GX_TAG_W'(t)) begin
          queued[t] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      rank[t] = (slot_of[t] >= u_egress.queue_read) ? slot_of[t] - u_egress.queue_read :
          QUEUE_W'(32'(slot_of[t]) + QUEUE_DEPTH - 32'(u_egress.queue_read));
    end
  end

  // Find each tag in the port
  logic [TAGS-1:0] at_ingress;
  logic [TAGS-1:0][1:0] in_ingress_queue;
  logic [TAGS-1:0] at_stage;
  logic [TAGS-1:0] at_error;
  logic [TAGS-1:0][1:0] in_skid;
  logic [TAGS-1:0] at_back;
  logic [TAGS-1:0] at_release;
  logic [TAGS-1:0][PLACE_W-1:0] places;
  logic [TAGS-1:0] holds_entry;
  logic [TAGS-1:0] holds_write;
  gx_status_e [TAGS-1:0] status;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      at_ingress[t] = accepted_last && accepted_tag == TAG_BITS'(t);
      in_ingress_queue[t] = '0;
      for (int i = 0; i < INGRESS_DEPTH; i++) begin
        in_ingress_queue[t] +=
            2'(in_window(i, u_ingress.u_queue.read_index, u_ingress.u_queue.count, INGRESS_DEPTH) &&
               u_ingress.u_queue.storage[i].tag == GX_TAG_W'(t));
      end
      at_stage[t] = u_decode.stage_valid && u_decode.stage_tag == GX_TAG_W'(t);
      at_error[t] = u_egress.derr_held_valid && u_egress.derr_held.tag == GX_TAG_W'(t);
      in_skid[t]  = '0;
      for (int c = 0; c < CHANS; c++) begin
        in_skid[t] += 2'(u_egress.skid_valid[c] && u_egress.skid[c].tag == GX_TAG_W'(t));
      end
      at_back[t] = left[t] != '0 || in_skid[t] != '0 || u_egress.pair_seen[t];
      at_release[t] = u_egress.tag_release_valid && u_egress.tag_release_tag == GX_TAG_W'(t);
      places[t] = PLACE_W'(at_ingress[t]) + PLACE_W'(in_ingress_queue[t]) + PLACE_W'(at_stage[t])
          + PLACE_W'(at_error[t]) + PLACE_W'(at_back[t]) + PLACE_W'(queued[t])
          + PLACE_W'(at_release[t]);
      holds_entry[t] = op[t] == GX_OP_READ
          && (at_error[t] || at_back[t] || queued[t] || at_release[t]);
      holds_write[t] = op[t] == GX_OP_WRITE
          && (at_stage[t] || at_error[t] || at_back[t] || queued[t] || at_release[t]);
      status[t] = miss[t] ? GX_STATUS_ADDR_ERROR : (failed[t] ? GX_STATUS_MEM_ERROR : GX_STATUS_OKAY);
    end
  end

  // Check that every place holds an outstanding tag, once
  logic places_known;
  logic [TAGS-1:0] place_once;

  always_comb begin
    places_known = 1'b1;
    for (int i = 0; i < INGRESS_DEPTH; i++) begin
      if (in_window(
              i, u_ingress.u_queue.read_index, u_ingress.u_queue.count, INGRESS_DEPTH
          ) && 32'(u_ingress.u_queue.storage[i].tag) >= TAGS) begin
        places_known = 1'b0;
      end
    end
    for (int c = 0; c < CHANS; c++) begin
      if (u_egress.skid_valid[c] && 32'(u_egress.skid[c].tag) >= TAGS) begin
        places_known = 1'b0;
      end
    end
    // Every slot of the queue holds a queued tag
    if (32'(u_egress.queue_count) != $countones(queued)) begin
      places_known = 1'b0;
    end
    for (int k = 0; k < TAGS; k++) begin
      logic ranked;
      ranked = 1'b0;
      for (int t = 0; t < TAGS; t++) begin
        ranked |= queued[t] && 32'(rank[t]) == k;
      end
      if (k < 32'(u_egress.queue_count) && !ranked) begin
        places_known = 1'b0;
      end
    end
    if ((u_decode.stage_valid && 32'(u_decode.stage_tag) >= TAGS)
        || (u_egress.derr_held_valid && 32'(u_egress.derr_held.tag) >= TAGS)
        || (u_egress.tag_release_valid && 32'(u_egress.tag_release_tag) >= TAGS)
        || (accepted_last && u_ingress.in_tag != GX_TAG_W'(accepted_tag))
        || 32'(u_egress.queue_read) >= QUEUE_DEPTH || 32'(u_egress.queue_count) > QUEUE_DEPTH
        || u_egress.queue_write != ((32'(u_egress.queue_read) + 32'(u_egress.queue_count)
        >= QUEUE_DEPTH) ? u_egress.queue_read + u_egress.queue_count - QUEUE_DEPTH :
        u_egress.queue_read + u_egress.queue_count)) begin
      places_known = 1'b0;
    end
    for (int t = 0; t < TAGS; t++) begin
      place_once[t] = places[t] <= PLACE_W'(1) && (places[t] == '0 || outstanding[t])
          && (places[t] != '0 || !outstanding[t] || flush_req)
          && u_ingress.busy[t] == (places[t] != '0 && !at_ingress[t]);
    end
  end

  i_places_known :
  assert property (@(posedge clk) disable iff (!rst_n) places_known);

  i_place_once :
  assert property (@(posedge clk) disable iff (!rst_n) place_once == '1);

  // Check what each place holds
  logic [TAGS-1:0] content_ok;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      content_ok[t] = 1'b1;
      if (at_ingress[t] && (u_ingress.in_op != op[t]
          || u_ingress.in_line[GX_HLINE_W-1:GX_LINE_W+1] != PAGE_HIGH_W'(miss[t]))) begin
        content_ok[t] = 1'b0;
      end
      for (int i = 0; i < INGRESS_DEPTH; i++) begin
        if (in_window(
                i, u_ingress.u_queue.read_index, u_ingress.u_queue.count, INGRESS_DEPTH
            ) && u_ingress.u_queue.storage[i].tag == GX_TAG_W'(t) &&
                (u_ingress.u_queue.storage[i].op != op[t] || u_ingress.u_queue.storage[i].line_addr[
                 GX_HLINE_W-1:GX_LINE_W+1] != PAGE_HIGH_W'(miss[t]))) begin
          content_ok[t] = 1'b0;
        end
      end
      if (at_stage[t] && (u_decode.stage_op != op[t] || u_decode.stage_error != miss[t]
          || u_decode.stage_bank != '0)) begin
        content_ok[t] = 1'b0;
      end
      if (at_error[t] && (u_egress.derr_held.op != op[t] || !miss[t])) begin
        content_ok[t] = 1'b0;
      end
      if ((at_ingress[t] || in_ingress_queue[t] != '0 || at_stage[t] || at_error[t])
          && (routed[t] || left[t] != '0)) begin
        content_ok[t] = 1'b0;
      end
      if (at_back[t] && (miss[t] || !routed[t] || (paired[t] && op[t] != GX_OP_WRITE)
          || 32'(left[t]) + 32'(in_skid[t]) + 32'(u_egress.pair_seen[t]) != (paired[t] ? 2 : 1)
          || (table_error[t] && (paired[t] || in_skid[t] != '0 || failed[t]))
          || (u_egress.pair_seen[t] && !paired[t]))) begin
        content_ok[t] = 1'b0;
      end
      if (at_back[t] && !table_error[t]) begin
        logic skid_failed;
        skid_failed = u_egress.pair_seen[t] && u_egress.pair_error[t];
        for (int c = 0; c < CHANS; c++) begin
          if (u_egress.skid_valid[c] && u_egress.skid[c].tag == GX_TAG_W'(t)) begin
            if (u_egress.skid[c].status != GX_STATUS_OKAY) begin
              skid_failed = 1'b1;
            end
            if (u_egress.skid[c].op != op[t] || u_egress.skid[c].pair != paired[t]
                || u_egress.skid[c].host != '0
                || !(u_egress.skid[c].status inside {GX_STATUS_OKAY, GX_STATUS_MEM_ERROR})) begin
              content_ok[t] = 1'b0;
            end
          end
        end
        if (failed[t] != skid_failed) begin
          content_ok[t] = 1'b0;
        end
      end
      if (queued[t] && (32'(slot_of[t]) >= QUEUE_DEPTH
          || 32'(rank[t]) >= 32'(u_egress.queue_count)
          || u_egress.queue[slot_of[t]].tag != GX_TAG_W'(t)
          || u_egress.queue[slot_of[t]].op != op[t] || u_egress.queue[slot_of[t]].status != status[t]
          || !(miss[t] || (routed[t] && left[t] == '0)))) begin
        content_ok[t] = 1'b0;
      end
      if (at_release[t] && (u_egress.rsp_entry_release != (op[t] == GX_OP_READ)
          || !(miss[t] || (routed[t] && left[t] == '0)))) begin
        content_ok[t] = 1'b0;
      end
    end
  end

  i_content :
  assert property (@(posedge clk) disable iff (!rst_n) content_ok == '1);

  // Check the response stage
  logic response_ok;

  assign response_ok = (!rsp_valid || (u_egress.tag_release_valid
      && u_egress.tag_release_tag == rsp.tag && rsp.op == op[rsp_tag]
      && rsp.status == status[rsp_tag]))
      && (!u_egress.tag_release_valid || rsp_valid || flush_req)
      && (u_egress.tag_release_valid || !u_egress.rsp_entry_release);

  i_response_stage :
  assert property (@(posedge clk) disable iff (!rst_n) response_ok);

  i_response_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(u_egress.credits) + 32'(rsp_valid) == 32'(rsp_credits) && rsp_credits <= 9'd255);

  // Check the ingress register against the host a cycle earlier
  logic ingress_ok;

  assign ingress_ok = u_ingress.running == up && u_egress.running == up
      && u_ingress.in_valid == presented_last && u_ingress.in_flush == flush_last
      && u_ingress.prev_flush == flush_before && u_ingress.accept == accepted_last
      && (presented_last || !spent_last) && (spent_last || !accepted_last);

  i_ingress_register :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_ok);

  // Check the request credits
  // Around the end of a flush the host and the ingress zero their credits in
  // different cycles, so the counts are compared only away from it.
  logic credits_ok;

  assign credits_ok = (spent_last || !presented_last || credits == '0)
      && 32'(u_ingress.host_credits) + 32'(u_ingress.owed_credits)
      + 32'(u_ingress.u_queue.count) + 32'(u_ingress.req_credit) == INGRESS_DEPTH
      && (flush_last || flush_before
      || 32'(u_ingress.host_credits) == 32'(credits) + 32'(spent_last))
      && (!(flush_last || flush_before) || (credits == '0 && !u_ingress.req_credit));

  i_request_credits :
  assert property (@(posedge clk) disable iff (!rst_n) credits_ok);

  // Check the request queue and the busy tags
  logic ingress_queue_ok;
  logic busy_ok;

  assign ingress_queue_ok = 32'(u_ingress.u_queue.count) <= INGRESS_DEPTH
      && 32'(u_ingress.u_queue.write_index) == (32'(u_ingress.u_queue.read_index)
      + 32'(u_ingress.u_queue.count)) % INGRESS_DEPTH
      && u_ingress.u_queue.push_ready == (up && 32'(u_ingress.u_queue.count) != INGRESS_DEPTH);

  assign busy_ok = 32'(u_ingress.tag_count) == $countones(
      u_ingress.busy
  ) && u_ingress.busy[GX_TAGS-1:TAGS] == '0 &&
      (!u_ingress.flush_done || (u_ingress.tag_count == '0 && flush_last)) &&
      (!flush_seen_done || outstanding == '0);

  i_request_queue :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_queue_ok);

  i_busy_tags :
  assert property (@(posedge clk) disable iff (!rst_n) busy_ok);

  // Check the first cycles after reset
  // Nothing is accepted before the decoder windows settle, and the first cycle
  // holds the reset values.
  localparam logic [1:0] DECODE_WARM = 2'd3;

  logic start_ok;

  assign start_ok = up == (u_decode.warmup != '0)
      && (u_decode.warmup == DECODE_WARM
      || (!u_decode.stage_valid && u_ingress.u_queue.count == '0))
      && (u_decode.warmup >= 2'd2 || outstanding == '0)
      && (u_decode.warmup != 2'd2 || outstanding == at_ingress)
      && (up || (32'(u_ingress.owed_credits) == INGRESS_DEPTH && !u_ingress.req_credit
      && !flush_last && !presented_last && !flush_seen_done && credits == '0
      && rsp_credits == '0 && !u_ingress.flush_done));

  i_start :
  assert property (@(posedge clk) disable iff (!rst_n) start_ok);

  // Check the decoder windows and read-return entries
  logic windows_ok;

  assign windows_ok = (u_decode.warmup == '0 || (32'(u_decode.pool_end) == POOL_PAGES
      && 32'(u_decode.limit[0]) == EXTENT_PAGES && u_decode.below[0] == '0
      && u_decode.offset[0] == GX_POOL_PAGE_W'(-EXTENT_POOL_PAGE)))
      && (u_decode.warmup < 2'd2 || 32'(u_decode.span[0]) == SPAN)
      && (u_decode.warmup != DECODE_WARM
      || (u_decode.low[0] == '0 && 32'(u_decode.high[0]) == SPAN));

  i_decode_windows :
  assert property (@(posedge clk) disable iff (!rst_n) windows_ok);

  i_read_entries :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(u_decode.u_entries.avail) + $countones(
      holds_entry
  ) == CFG.rsp_entries);

  // Check the write rows of the version with free lists
  if (!ROW_PER_TAG) begin : g_row_pool
    // The write flag is the top bit of a tag's record, above its row
    localparam int unsigned WRITE_FLAG = $clog2(CFG.wdb_entries + CFG.ingress_depth);

    logic [TAGS-1:0] record_ok;

    always_comb begin
      for (int t = 0; t < TAGS; t++) begin
        record_ok[t] = !u_ingress.busy[t]
            || u_ingress.g_row_pool.u_tag_record.g_flops.memory[t][WRITE_FLAG]
            == (op[t] == GX_OP_WRITE);
      end
    end

    logic release_ok;
    logic writes_ok;

    assign release_ok = u_ingress.g_row_pool.release_pending == released_last
        && (!released_last || u_ingress.g_row_pool.release_record.is_write == released_write_last);

    assign writes_ok = 32'(u_ingress.g_row_pool.writes_out) == $countones(
        holds_write
    ) + 32'(released_last && released_write_last) &&
        32'(u_ingress.g_row_pool.writes_out) <= CFG.wdb_entries;

    i_write_records :
    assert property (@(posedge clk) disable iff (!rst_n) record_ok == '1 && release_ok);

    i_write_limit :
    assert property (@(posedge clk) disable iff (!rst_n) writes_ok);
  end

endmodule

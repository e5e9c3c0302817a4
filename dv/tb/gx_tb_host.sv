// Host port agent

module gx_tb_host
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
#(
    parameter int unsigned HOST = 0,
    parameter int unsigned INITIAL_CREDITS = 16
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         req_valid,
    output gx_host_req_t req,
    input  logic         req_credit,
    input  logic         rsp_valid,
    input  gx_host_rsp_t rsp,
    output logic         rsp_credit,
    output logic         flush_req,
    input  logic         flush_done
);

  gx_tb_host_ctl ctl;
  longint unsigned now;
  longint unsigned cycles_out_of_reset;
  longint unsigned flush_cycles;
  longint unsigned release_cycles;
  int unsigned credits_to_give;
  int unsigned credits_returned;
  int unsigned quiet_credit_cycles;
  bit flushing;
  bit flush_seen_done;

  // Registered request of the agent, and the request that answers a response in its own cycle
  logic agent_valid;
  gx_host_req_t agent_req;
  logic reuse_ready;
  gx_host_req_t reuse_req;
  logic reuse_fire;

  assign reuse_fire = reuse_ready && !agent_valid && rsp_valid === 1'b1 &&
      rsp.tag == reuse_req.tag;
  assign req_valid = agent_valid | reuse_fire;
  assign req = reuse_fire ? reuse_req : agent_req;

  initial begin
    ctl = new(HOST);
    host_ctl[HOST] = ctl;
  end

  function automatic int pick_free_tag();
    int start = $urandom_range(GX_TAGS - 1);
    while (ctl.reuse_freed_tags && ctl.freed_tags.size() > 0) begin
      int tag = int'(ctl.freed_tags.pop_back());
      if (!ctl.tag_busy[tag]) return tag;
    end
    for (int step = 0; step < GX_TAGS; step++) begin
      int tag = (start + step) % GX_TAGS;
      if (!ctl.tag_busy[tag]) return tag;
    end
    return -1;
  endfunction

  function automatic host_item_t random_item();
    host_item_t item;
    int unsigned region = $urandom_range(ctl.region_first.size() - 1);
    longint unsigned offset = {$urandom(), $urandom()} % ctl.region_lines[region];
    item.line_addr = ctl.region_first[region] + hline_t'(offset);
    item.tag_given = 1'b0;
    item.tag = '0;
    item.drop = DROP_NONE;
    item.data = '0;
    item.strb = '0;
    if ($urandom_range(99) < ctl.read_percent) begin
      item.op = GX_OP_READ;
    end else begin
      item.op   = GX_OP_WRITE;
      item.data = random_line();
      item.strb = ($urandom_range(99) < ctl.partial_percent) ? random_partial_strobe() : '1;
    end
    return item;
  endfunction

  // Tell whether the item may go out this cycle
  function automatic bit may_send(host_item_t item);
    case (item.drop)
      DROP_NO_CREDIT: return !flushing && ctl.credits == 0 && quiet_credit_cycles >= 8;
      DROP_FLUSHING: return flushing && flush_cycles > 2;
      default: return !flushing && ctl.credits > 0;
    endcase
  endfunction

  // Send the next request when a credit and a free tag allow
  function automatic void try_send(output bit sent_now, output gx_host_req_t request);
    host_item_t item;
    bit from_items = 1'b0;
    bit from_drops = 1'b0;
    bit busy_tag;
    int tag;
    sent_now = 1'b0;
    request  = '0;
    if (ctl.drops.size() > 0 && may_send(ctl.drops[0])) begin
      item = ctl.drops[0];
      from_drops = 1'b1;
    end else if (ctl.items.size() > 0) begin
      item = ctl.items[0];
      from_items = 1'b1;
    end else begin
      if (ctl.random_left == 0 || ctl.region_first.size() == 0) return;
      if ($urandom_range(99) >= ctl.rate_percent) return;
      item = random_item();
    end
    if (!may_send(item)) return;
    if (ctl.outstanding >= ctl.outstanding_limit && !item.tag_given) return;
    if (item.tag_given) begin
      tag = 32'(item.tag);
    end else begin
      tag = pick_free_tag();
      if (tag < 0) return;
    end
    if (from_drops) void'(ctl.drops.pop_front());
    else if (from_items) void'(ctl.items.pop_front());
    else ctl.random_left--;

    request.op = item.op;
    request.tag = GX_TAG_W'(tag);
    request.line_addr = item.line_addr;
    request.strb = (item.op == GX_OP_WRITE) ? item.strb : '0;
    request.data = (item.op == GX_OP_WRITE) ? item.data : '0;
    sent_now = 1'b1;
    if (item.drop == DROP_NONE) ctl.credits--;

    // A request with a busy tag, without a credit or during flush is dropped by the block
    busy_tag = ctl.tag_busy[tag];
    if (item.drop != DROP_NONE || busy_tag) begin
      ctl.dropped_sent++;
      cover_hit(
          busy_tag ? "host.drop_tag_busy" : (item.drop == DROP_NO_CREDIT ?
                "host.drop_no_credit" : "host.drop_flushing"));
      note($sformatf(
           "host %0d: sends tag %0d line %h to be dropped (%s)",
           HOST,
           tag,
           item.line_addr,
           busy_tag ? "tag busy" : item.drop.name()
           ));
      return;
    end
    ctl.tag_busy[tag] = 1'b1;
    ctl.outstanding++;
    ctl.sent++;
    if (request.op == GX_OP_WRITE && request.strb != '1) cover_hit("host.partial_write");
    if (request.op == GX_OP_READ && model.write_pending(HOST, request.line_addr)) begin
      cover_hit("host.read_behind_write");
    end
    if (ctl.outstanding == GX_TAGS) cover_hit("host.all_tags_outstanding");
    if (tracing()) begin
      note($sformatf("trace host %0d: %s tag %0d line %h", HOST, request.op.name(), tag,
                     request.line_addr));
    end
    model.on_request(HOST, request, now + 1);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (ctl != null) ctl.clear_state();
      agent_valid <= (ctl != null) && ctl.reset_probe;
      agent_req <= (ctl != null && ctl.reset_probe) ? ctl.probe : '0;
      reuse_ready <= 1'b0;
      reuse_req <= '0;
      rsp_credit <= 1'b0;
      flush_req <= 1'b0;
      cycles_out_of_reset = 0;
      credits_to_give = 0;
      credits_returned = 0;
      quiet_credit_cycles = 0;
      flushing = 1'b0;
      flush_seen_done = 1'b0;
      release_cycles = 0;
    end else begin
      bit send;
      bit fired;
      gx_host_req_t request;
      fired = reuse_fire;
      now++;
      cycles_out_of_reset++;
      release_cycles++;
      if (cycles_out_of_reset == 1) begin
        credits_to_give = ctl.rsp_buffer;
        ctl.reset_probe = 1'b0;
      end

      // Request credits
      if (req_credit === 1'b1) begin
        if (flushing && flush_cycles > 1) begin
          fail($sformatf("host %0d: request credit returned during flush", HOST));
        end
        if (cycles_out_of_reset == 1) begin
          fail($sformatf("host %0d: credit in the first cycle after reset", HOST));
        end
        ctl.credits++;
        ctl.credit_pulses++;
        quiet_credit_cycles = 0;
        if (ctl.first_credit_cycle == 0) ctl.first_credit_cycle = now;
        if (ctl.credits > INITIAL_CREDITS) begin
          fail($sformatf("host %0d: holds %0d request credits", HOST, ctl.credits));
        end
      end else begin
        quiet_credit_cycles++;
        if (req_credit !== 1'b0) fail($sformatf("host %0d: req_credit is %b", HOST, req_credit));
      end

      // Responses, checked against the credits the block had seen
      if (rsp_valid === 1'b1) begin
        if (flushing && flush_cycles > 1) begin
          fail($sformatf("host %0d: response tag %0d during flush", HOST, rsp.tag));
        end else begin
          if (rsp.status == GX_STATUS_MEM_ERROR) cover_hit("response.mem_error");
          if (rsp.status == GX_STATUS_ADDR_ERROR) cover_hit("response.addr_error");
          if (ctl.rsp_credits_held == 0) begin
            fail($sformatf("host %0d: response tag %0d without a response credit", HOST, rsp.tag));
          end else begin
            ctl.rsp_credits_held--;
          end
          if (tracing()) begin
            note($sformatf("trace host %0d: response %s tag %0d status %0d data %h", HOST,
                           rsp.op.name(), rsp.tag, rsp.status, rsp.data[63:0]));
          end
          model.on_response(HOST, rsp, now);
          if (ctl.tag_busy[rsp.tag]) begin
            ctl.tag_busy[rsp.tag] = 1'b0;
            ctl.outstanding--;
            if (ctl.reuse_freed_tags) ctl.freed_tags.push_back(32'(rsp.tag));
          end
          ctl.received++;
          ctl.last_response_cycle = now;
          if (ctl.keep_responses) ctl.seen.push_back('{rsp, now});
          credits_returned++;
        end
      end else if (rsp_valid !== 1'b0) begin
        fail($sformatf("host %0d: rsp_valid is %b", HOST, rsp_valid));
      end
      if (rsp_credit && !flushing) ctl.rsp_credits_held++;

      // The reused tag went out with its own response, after which the tag is free
      if (fired) begin
        ctl.credits--;
        ctl.tag_busy[reuse_req.tag] = 1'b1;
        ctl.outstanding++;
        ctl.sent++;
        ctl.reused++;
        ctl.reuse_armed = 1'b0;
        note($sformatf("host %0d: tag %0d reused in the cycle of its response (%s line %h)", HOST,
                       reuse_req.tag, reuse_req.op.name(), reuse_req.line_addr));
        model.on_request(HOST, reuse_req, now);
      end

      // Flush level, with the model told once the block has seen it
      if (ctl.flush && !flushing) begin
        flushing = 1'b1;
        flush_cycles = 0;
        flush_seen_done = 1'b0;
        note($sformatf("host %0d: flush requested with %0d outstanding", HOST, ctl.outstanding));
        if (ctl.outstanding > 0) cover_hit("host.flush_with_outstanding");
      end
      if (flushing) begin
        flush_cycles++;
        if (flush_cycles == 2) model.on_flush(HOST);
        if (flush_done === 1'b1 && flush_cycles > 1) flush_seen_done = 1'b1;
        if (!ctl.flush && flush_seen_done) begin
          flushing = 1'b0;
          release_cycles = 0;
          for (int tag = 0; tag < GX_TAGS; tag++) ctl.tag_busy[tag] = 1'b0;
          ctl.outstanding = 0;
          ctl.credits = 0;
          ctl.rsp_credits_held = 0;
          credits_to_give = ctl.rsp_buffer;
          credits_returned = 0;
          note($sformatf("host %0d: flush released", HOST));
        end
      end else if (flush_done !== 1'b0 && cycles_out_of_reset > 1 && release_cycles > 2) begin
        fail($sformatf("host %0d: flush_done is %b without flush_req", HOST, flush_done));
      end
      flush_req  <= flushing;

      // Give response credits, one pulse per cycle
      rsp_credit <= 1'b0;
      if (!flushing && cycles_out_of_reset > 1 && !ctl.withhold_all) begin
        if (credits_to_give == 0 && credits_returned > 0 && $urandom_range(
                99
            ) >= ctl.withhold_percent) begin
          credits_returned--;
          credits_to_give++;
        end
        if (credits_to_give > 0) begin
          credits_to_give--;
          rsp_credit <= 1'b1;
        end
      end

      if (ctl.credits == 0 && ctl.items.size() > 0) cover_hit("host.out_of_credits");
      if (ctl.rsp_credits_held == 0 && ctl.outstanding > 0) cover_hit("host.no_response_credit");

      // Present at most one request, and none while a reuse waits for its response
      send = 1'b0;
      request = '0;
      if (!ctl.reuse_armed) try_send(send, request);
      agent_valid <= send;
      agent_req <= request;
      reuse_ready <= ctl.reuse_armed && ctl.credits > 0 && !flushing;
      reuse_req <= ctl.reuse_request;
    end
  end

endmodule

// AXI4 memory subordinate model

module gx_tb_axi_mem
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
#(
    parameter int unsigned CHANNEL = 0,
    parameter int unsigned LATENCY = 40,
    parameter string NAME = "mem"
) (
    input  logic        clk,
    input  logic        rst_n,
    input  gx_axi_req_t req,
    output gx_axi_rsp_t rsp
);

  typedef struct {
    logic [GX_AXI_ID_W-1:0] id;
    caddr_t caddr;
    longint unsigned due;
    longint unsigned order;
    line_t data;
    mask_t strb;
    logic [1:0] resp;
    bit reorder;
    int unsigned hold;
  } txn_t;

  gx_tb_mem_store store;
  txn_t reads[$];
  txn_t writes[$];
  gx_axi_ax_t aw_waiting[$];
  gx_axi_w_t w_waiting[$];
  bit id_busy[GX_TAGS];
  longint unsigned now;
  longint unsigned order_count;
  longint unsigned cycles_out_of_reset;
  txn_t read_shown;
  txn_t write_shown;

  // Values sampled at the previous edge, for the stability checks
  gx_axi_req_t last_req;
  gx_axi_rsp_t last_rsp;

  initial begin
    store = new(CHANNEL, NAME, LATENCY);
    mem[CHANNEL] = store;
  end

  function automatic bit ax_fields_ok(gx_axi_ax_t ax);
    return ax.len == 8'd0 && ax.size == GX_AXI_SIZE_64B && ax.burst == GX_AXI_BURST_INCR &&
        ax.lock == 1'b0 && ax.cache == 4'd0 && ax.prot == 3'd0 && ax.qos <= 4'd1 &&
        ax.addr[GX_LINE_OFFSET_W-1:0] == '0;
  endfunction

  function automatic int unsigned delay(int unsigned extra_max, int unsigned extra);
    int unsigned result = store.latency + extra;
    if (store.jitter > 0) result += $urandom_range(store.jitter);
    if (extra_max > 0) result += $urandom_range(extra_max);
    return result;
  endfunction

  function automatic void accept_read(gx_axi_ax_t ar);
    txn_t txn;
    int unsigned extra;
    if (!ax_fields_ok(ar)) fail($sformatf("%s: AR with bad fields %p", NAME, ar));
    if (store.check_unique_ids && id_busy[ar.id]) begin
      fail($sformatf("%s: AR reuses ID %0d before its response", NAME, ar.id));
    end
    id_busy[ar.id] = 1'b1;
    txn.id = ar.id;
    txn.caddr = caddr_t'(ar.addr >> GX_LINE_OFFSET_W);
    store.apply_rules(txn.caddr, 1'b0, txn.resp, extra, txn.hold);
    txn.due = now + 64'(delay(0, extra));
    txn.order = order_count++;
    txn.strb = '0;
    // The mode of the access is kept with it, because a test may change it while reads are in
    // flight
    txn.reorder = store.reorder;
    if (!txn.reorder) txn.data = store.read_line(txn.caddr);
    reads.push_back(txn);
    store.reads++;
    if (store.watched.exists(txn.caddr)) store.watched[txn.caddr]++;
    if (reads.size() > store.peak_reads) store.peak_reads = reads.size();
    if (reads.size() == 128) cover_hit("memory.reads_128_in_flight");
  endfunction

  function automatic void land_write(txn_t txn);
    if (txn.resp == GX_AXI_RESP_OKAY) store.write_line(txn.caddr, txn.data, txn.strb);
  endfunction

  // Tell whether a written byte or the strobe is unknown
  function automatic bit unknown_bytes(gx_axi_w_t w);
    if ($isunknown(w.strb)) return 1'b1;
    for (int byte_index = 0; byte_index < GX_STRB_W; byte_index++) begin
      if (w.strb[byte_index] && $isunknown(w.data[byte_index*8+:8])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void accept_write(gx_axi_ax_t aw, gx_axi_w_t w);
    txn_t txn;
    int unsigned extra;
    if (!ax_fields_ok(aw)) fail($sformatf("%s: AW with bad fields %p", NAME, aw));
    if (!w.last) fail($sformatf("%s: W without last", NAME));
    if (unknown_bytes(w)) begin
      fail($sformatf(
           "%s: W to line %h with unknown data or strobe (strobe %h, data %h)",
           NAME,
           aw.addr >> GX_LINE_OFFSET_W,
           w.strb,
           w.data[63:0]
           ));
    end
    if (store.check_unique_ids && id_busy[aw.id]) begin
      fail($sformatf("%s: AW reuses ID %0d before its response", NAME, aw.id));
    end
    id_busy[aw.id] = 1'b1;
    txn.id = aw.id;
    txn.caddr = caddr_t'(aw.addr >> GX_LINE_OFFSET_W);
    store.apply_rules(txn.caddr, 1'b1, txn.resp, extra, txn.hold);
    txn.due = now + 64'(delay(store.write_delay_max, extra));
    txn.order = order_count++;
    txn.data = w.data;
    txn.strb = w.strb;
    txn.reorder = store.reorder;
    if (!txn.reorder) land_write(txn);
    writes.push_back(txn);
    store.writes++;
    if (writes.size() > store.peak_writes) store.peak_writes = writes.size();
  endfunction

  // Pick a due transaction that no older one of the same ID precedes: the oldest in order
  // mode, so that a transaction held by a delay or hold rule does not hold up the others, or
  // any of them at random when reordering
  function automatic int pick(ref txn_t list[$], input bit oldest);
    int chosen[$];
    for (int index = 0; index < list.size(); index++) begin
      bit blocked = 1'b0;
      for (int older = 0; older < index; older++) begin
        if (list[older].id == list[index].id) blocked = 1'b1;
      end
      if (!blocked && list[index].due <= now && !store.held(list[index].hold)) begin
        if (oldest) return index;
        chosen.push_back(index);
      end
    end
    if (chosen.size() == 0) return -1;
    return chosen[$urandom_range(chosen.size()-1)];
  endfunction

  // Count a read that sees memory before an earlier write to its line lands
  function automatic void note_overtakes(txn_t txn, bit is_write, int index);
    foreach (writes[other]) begin
      if (writes[other].caddr == txn.caddr && writes[other].order < txn.order &&
          (!is_write || other != index)) begin
        if (is_write) begin
          store.writes_swapped++;
          cover_hit("memory.writes_swapped");
        end else begin
          store.reads_passed_write++;
          cover_hit("memory.read_ahead_of_write");
        end
      end
    end
  endfunction

  function automatic void reset_state();
    reads.delete();
    writes.delete();
    aw_waiting.delete();
    w_waiting.delete();
    for (int id = 0; id < GX_TAGS; id++) id_busy[id] = 1'b0;
    cycles_out_of_reset = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_state();
      rsp <= '0;
      last_req <= '0;
      last_rsp <= '0;
    end else begin
      gx_axi_rsp_t next;
      int chosen;
      now++;
      cycles_out_of_reset++;
      next = rsp;

      // Check the manager's handshake rules
      if (cycles_out_of_reset > 1 && store.check_ready_high) begin
        if (!req.r_ready || !req.b_ready) fail($sformatf("%s: r_ready or b_ready low", NAME));
      end
      if (cycles_out_of_reset == 1 && (req.ar_valid || req.aw_valid || req.w_valid)) begin
        fail($sformatf("%s: valid in the first cycle after reset", NAME));
      end
      if (last_req.ar_valid && !last_rsp.ar_ready && (!req.ar_valid || req.ar != last_req.ar)) begin
        fail($sformatf("%s: AR dropped or changed before ready", NAME));
      end
      if (last_req.aw_valid && !last_rsp.aw_ready && (!req.aw_valid || req.aw != last_req.aw)) begin
        fail($sformatf("%s: AW dropped or changed before ready", NAME));
      end
      if (last_req.w_valid && !last_rsp.w_ready && (!req.w_valid || req.w != last_req.w)) begin
        fail($sformatf("%s: W dropped or changed before ready", NAME));
      end
      last_req <= req;
      last_rsp <= rsp;

      // Finish the responses taken this edge
      if (rsp.r_valid && req.r_ready) begin
        id_busy[read_shown.id] = 1'b0;
        next.r_valid = 1'b0;
      end
      if (rsp.b_valid && req.b_ready) begin
        id_busy[write_shown.id] = 1'b0;
        next.b_valid = 1'b0;
      end

      // Take new requests
      if (tracing()) begin
        if (req.ar_valid && rsp.ar_ready) begin
          note($sformatf(
               "trace %s: AR id %0d line %h", NAME, req.ar.id, req.ar.addr >> GX_LINE_OFFSET_W));
        end
        if (req.aw_valid && rsp.aw_ready) begin
          note($sformatf(
               "trace %s: AW id %0d line %h", NAME, req.aw.id, req.aw.addr >> GX_LINE_OFFSET_W));
        end
        if (req.w_valid && rsp.w_ready) begin
          note($sformatf("trace %s: W strb %h data %h", NAME, req.w.strb, req.w.data[63:0]));
        end
        if (rsp.r_valid && req.r_ready) begin
          note($sformatf("trace %s: R id %0d data %h", NAME, rsp.r.id, rsp.r.data[63:0]));
        end
        if (rsp.b_valid && req.b_ready) note($sformatf("trace %s: B id %0d", NAME, rsp.b.id));
      end
      if (req.ar_valid && rsp.ar_ready) accept_read(req.ar);
      if (req.aw_valid && rsp.aw_ready) aw_waiting.push_back(req.aw);
      if (req.w_valid && rsp.w_ready) w_waiting.push_back(req.w);
      if (aw_waiting.size() > 0 && w_waiting.size() > 0) begin
        accept_write(aw_waiting.pop_front(), w_waiting.pop_front());
      end

      // Offer one read beat
      if (!next.r_valid) begin
        chosen = pick(reads, !store.reorder);
        if (chosen >= 0) begin
          read_shown = reads[chosen];
          reads.delete(chosen);
          if (read_shown.reorder) begin
            note_overtakes(read_shown, 1'b0, -1);
            read_shown.data = store.read_line(read_shown.caddr);
          end
          if (read_shown.resp != GX_AXI_RESP_OKAY) begin
            read_shown.data = fill_pattern(CHANNEL + 16, read_shown.caddr, 1);
            store.error_responses++;
            cover_hit("memory.read_error");
          end
          next.r_valid = 1'b1;
          next.r.id = read_shown.id;
          next.r.data = read_shown.data;
          next.r.resp = read_shown.resp;
          next.r.last = 1'b1;
        end
      end

      // Offer one write response, landing the write now when reordering
      if (!next.b_valid) begin
        chosen = pick(writes, !store.reorder);
        if (chosen >= 0) begin
          write_shown = writes[chosen];
          if (write_shown.reorder) begin
            note_overtakes(write_shown, 1'b1, chosen);
            land_write(write_shown);
          end
          writes.delete(chosen);
          if (write_shown.resp != GX_AXI_RESP_OKAY) begin
            store.error_responses++;
            cover_hit("memory.write_error");
          end
          next.b_valid = 1'b1;
          next.b.id = write_shown.id;
          next.b.resp = write_shown.resp;
        end
      end

      // Offer ready with random backpressure and a 256-deep limit
      next.ar_ready = reads.size() < MEM_OUTSTANDING - 1 &&
          ($urandom_range(99) < store.ready_percent);
      next.aw_ready = writes.size() + aw_waiting.size() < MEM_OUTSTANDING - 1 &&
          aw_waiting.size() < 4 && ($urandom_range(99) < store.ready_percent) &&
          (store.aw_ready_percent >= 100 || $urandom_range(99) < store.aw_ready_percent);
      next.w_ready = w_waiting.size() < 4 && ($urandom_range(99) < store.ready_percent);
      rsp <= next;
    end
  end

  // Nothing is raised by the manager while the block is in reset
  always @(posedge clk) begin
    if (!rst_n && (req.ar_valid !== 1'b0 || req.aw_valid !== 1'b0 || req.w_valid !== 1'b0 ||
                   req.r_ready !== 1'b0 || req.b_ready !== 1'b0)) begin
      fail($sformatf("%s: valid or ready not low in reset", NAME));
    end
  end

endmodule

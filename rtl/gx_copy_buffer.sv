// Migration copy buffer

module gx_copy_buffer
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // Entry reservations of the slots
    input  logic [CFG.slots-1:0]                                              credit_request,
    output logic [CFG.slots-1:0]                                              credit_grant,
    input  logic [CFG.slots-1:0]                                              reclaim_request,
    output logic [CFG.slots-1:0]                                              reclaim_grant,
    input  logic [CFG.slots-1:0][gx_log2(CFG.near_chans + CFG.far_chans)-1:0] slot_source,

    // Copy write targets of the slots
    input logic [CFG.slots-1:0]                                              slot_aborted,
    input logic [CFG.slots-1:0][gx_log2(CFG.near_chans + CFG.far_chans)-1:0] slot_target,
    input logic [CFG.slots-1:0][                             GX_CPAGE_W-1:0] slot_target_page,

    // Copy read results, one per source channel
    input logic [CFG.near_chans+CFG.far_chans-1:0]                release_valid,
    input logic [CFG.near_chans+CFG.far_chans-1:0]                store_valid,
    input logic [CFG.near_chans+CFG.far_chans-1:0][GX_SLOT_W-1:0] store_slot,
    input logic [CFG.near_chans+CFG.far_chans-1:0][GX_LINE_W-1:0] store_line,
    input logic [CFG.near_chans+CFG.far_chans-1:0][GX_DATA_W-1:0] store_data,

    // Lines of aborted slots dropped before their write
    output logic [CFG.near_chans+CFG.far_chans-1:0]                discard_valid,
    output logic [CFG.near_chans+CFG.far_chans-1:0][GX_SLOT_W-1:0] discard_slot,

    // Copy writes, one port per destination channel
    output logic     [CFG.near_chans+CFG.far_chans-1:0] creq_valid,
    input  logic     [CFG.near_chans+CFG.far_chans-1:0] creq_ready,
    output gx_creq_t [CFG.near_chans+CFG.far_chans-1:0] creq
);

  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned CHANS = CFG.near_chans + CFG.far_chans;
  localparam int unsigned CHAN_W = gx_log2(CHANS);
  localparam int unsigned SLOT_INDEX_W = gx_log2(SLOTS);
  localparam int unsigned ENTRIES = CFG.copy_buffers / CHANS;
  localparam int unsigned RAM_DEPTH = (ENTRIES < 2) ? 2 : ENTRIES;
  localparam int unsigned ENTRY_W = $clog2(RAM_DEPTH);
  localparam int unsigned FREE_W = $clog2(ENTRIES + 1) + 1;

  typedef struct packed {
    logic [ENTRY_W-1:0]   entry;
    logic [GX_SLOT_W-1:0] slot;
    logic [GX_LINE_W-1:0] line;
  } filled_t;

  if (ENTRIES < 1 || CFG.copy_buffers % CHANS != 0) begin : g_size_check
    $error("gx_copy_buffer: copy_buffers must be a nonzero multiple of the channel count");
  end

  logic [CHANS-1:0][GX_DATA_W-1:0] read_data;
  logic [CHANS-1:0] out_valid;
  logic [CHANS-1:0] out_taken;
  logic [CHANS-1:0][CHAN_W-1:0] out_target;
  logic [CHANS-1:0][GX_CADDR_W-1:0] out_caddr;
  logic [CHANS-1:0][GX_SLOT_W-1:0] out_slot;
  logic [CHANS-1:0][GX_LINE_W-1:0] out_line;
  logic [CHANS-1:0][SLOTS-1:0] partition_grant;
  logic [CHANS-1:0][SLOTS-1:0] partition_reclaim;
  logic [CHANS-1:0] store_lost;
  logic [CHANS-1:0][CHAN_W-1:0] port_pick;

  // Slice of a slot number that indexes the slot arrays
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SLOT_INDEX_W-1:0] slot_index(logic [GX_SLOT_W-1:0] slot);
    return slot[SLOT_INDEX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // One partition per source channel, since each channel returns at most one
  // line per cycle and the RAM has one write port.
  for (genvar part = 0; part < CHANS; part++) begin : g_part
    logic [FREE_W-1:0] free_count;
    logic [ENTRIES-1:0] entry_free;
    logic [ENTRIES-1:0] entry_pick;
    logic [ENTRY_W-1:0] entry_index;
    logic [SLOTS-1:0] credit_candidates;
    logic [SLOTS-1:0] credit_arb_grant;
    logic credit_arb_valid;
    logic credit_give;
    logic [SLOTS-1:0] reclaim_candidates;
    logic [SLOTS-1:0] reclaim_pick;
    logic fifo_push_ready;
    filled_t fill;
    logic head_valid;
    filled_t head;
    logic head_pop;
    logic head_discard;
    logic head_read;

    // Select the slots reserving in this partition
    always_comb begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        credit_candidates[slot]  = credit_request[slot] && slot_source[slot] == CHAN_W'(part);
        reclaim_candidates[slot] = reclaim_request[slot] && slot_source[slot] == CHAN_W'(part);
      end
    end

    gx_rr_arb #(
        .N(SLOTS)
    ) u_credit_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(credit_candidates),
        .advance(credit_give),
        .grant(credit_arb_grant),
        // verilator lint_off PINCONNECTEMPTY
        .grant_index(),
        // verilator lint_on PINCONNECTEMPTY
        .grant_valid(credit_arb_valid)
    );

    assign credit_give = credit_arb_valid && free_count != '0;
    assign partition_grant[part] = credit_give ? credit_arb_grant : '0;

    // Take back one unused reservation of an aborted slot per cycle
    assign reclaim_pick = reclaim_candidates & (~reclaim_candidates + SLOTS'(1));
    assign partition_reclaim[part] = reclaim_pick;

    // Pick the lowest free entry for arriving data
    assign entry_pick = entry_free & (~entry_free + ENTRIES'(1));
    always_comb begin
      entry_index = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        entry_index |= entry_pick[entry] ? ENTRY_W'(entry) : '0;
      end
    end
    assign store_lost[part] = store_valid[part] && entry_free == '0;
    assign fill.entry = entry_index;
    assign fill.slot = store_slot[part];
    assign fill.line = store_line[part];

    gx_ram_1r1w #(
        .WIDTH(GX_DATA_W),
        .DEPTH(RAM_DEPTH),
        .WRITE_EN_W(1)
    ) u_ram (
        .clk(clk),
        .read_enable(head_read),
        .read_address(head.entry),
        .read_data(read_data[part]),
        .write_enable(store_valid[part]),
        .write_address(entry_index),
        .write_data(store_data[part])
    );

    // Queue filled entries in arrival order
    gx_fifo #(
        .T(filled_t),
        .DEPTH(ENTRIES)
    ) u_filled (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(store_valid[part]),
        .push_ready(fifo_push_ready),
        .push_data(fill),
        .pop_valid(head_valid),
        .pop_ready(head_pop),
        .pop_data(head),
        // verilator lint_off PINCONNECTEMPTY
        .count()
        // verilator lint_on PINCONNECTEMPTY
    );

    // Read the head into the output stage, or drop it for an aborted slot
    assign head_pop = head_valid && (!out_valid[part] || out_taken[part]);
    assign head_discard = head_pop && slot_aborted[slot_index(head.slot)];
    assign head_read = head_pop && !head_discard;
    assign discard_valid[part] = head_discard;
    assign discard_slot[part] = head.slot;

    // Track free entries and reservations
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_count <= FREE_W'(ENTRIES);
        entry_free <= '1;
      end else begin
        free_count <= free_count - FREE_W'(credit_give) + FREE_W'(release_valid[part])
            + FREE_W'(reclaim_pick != '0) + FREE_W'(head_pop);
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (store_valid[part] && entry_pick[entry]) begin
            entry_free[entry] <= 1'b0;
          end else if (head_pop && head.entry == ENTRY_W'(entry)) begin
            entry_free[entry] <= 1'b1;
          end
        end
      end
    end

    // Hold the line being written out
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid[part]  <= 1'b0;
        out_target[part] <= '0;
        out_caddr[part]  <= '0;
        out_slot[part]   <= '0;
        out_line[part]   <= '0;
      end else begin
        if (head_read) begin
          out_valid[part]  <= 1'b1;
          out_target[part] <= slot_target[slot_index(head.slot)];
          out_caddr[part]  <= {slot_target_page[slot_index(head.slot)], head.line};
          out_slot[part]   <= head.slot;
          out_line[part]   <= head.line;
        end else if (out_taken[part]) begin
          out_valid[part] <= 1'b0;
        end
      end
    end

`ifndef SYNTHESIS
    a_store_has_entry :
    assert property (@(posedge clk) disable iff (!rst_n) !store_lost[part]);

    a_store_fifo_room :
    assert property (@(posedge clk) disable iff (!rst_n) store_valid[part] |-> fifo_push_ready);

    a_free_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) <= ENTRIES);

    a_reservations_fit :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) <= $countones(entry_free));
`endif
  end

  // Collect the reservations granted in every partition
  always_comb begin
    credit_grant  = '0;
    reclaim_grant = '0;
    for (int part = 0; part < CHANS; part++) begin
      credit_grant |= partition_grant[part];
      reclaim_grant |= partition_reclaim[part];
    end
  end

  // Send each destination channel its lines
  // A port keeps the partition it offered until the channel takes the line, so
  // valid and data stay stable while ready is low.
  for (genvar chan = 0; chan < CHANS; chan++) begin : g_port
    logic [CHANS-1:0] request;
    logic [CHANS-1:0] arb_grant;
    logic [CHAN_W-1:0] arb_index;
    logic arb_valid;
    logic lock_valid;
    logic [CHAN_W-1:0] lock_index;
    logic [CHAN_W-1:0] pick;
    logic transfer;

    always_comb begin
      for (int part = 0; part < CHANS; part++) begin
        request[part] = out_valid[part] && out_target[part] == CHAN_W'(chan);
      end
    end

    gx_rr_arb #(
        .N(CHANS)
    ) u_port_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(request),
        .advance(transfer && !lock_valid),
        .grant(arb_grant),
        .grant_index(arb_index),
        .grant_valid(arb_valid)
    );

    assign pick = lock_valid ? lock_index : arb_index;
    assign port_pick[chan] = pick;
    assign creq_valid[chan] = lock_valid || arb_valid;
    assign transfer = creq_valid[chan] && creq_ready[chan];

    always_comb begin
      creq[chan] = '0;
      creq[chan].kind = GX_CLS_COPY_WRITE;
      creq[chan].caddr = out_caddr[pick];
      creq[chan].unit = GX_SRC_MIGRATE;
      creq[chan].source = {out_slot[pick], out_line[pick]};
      creq[chan].data = read_data[pick];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lock_valid <= 1'b0;
        lock_index <= '0;
      end else begin
        lock_valid <= creq_valid[chan] && !creq_ready[chan];
        lock_index <= pick;
      end
    end

`ifndef SYNTHESIS
    a_creq_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        creq_valid[chan] && !creq_ready[chan] |=> creq_valid[chan]);

    a_creq_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        creq_valid[chan] && !creq_ready[chan] |=> $stable(
        creq[chan]
    ));

    a_lock_offered :
    assert property (@(posedge clk) disable iff (!rst_n) lock_valid |-> request[lock_index]);

    a_arb_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arb_grant));
`endif
  end

  // Mark each output line taken by its port
  always_comb begin
    out_taken = '0;
    for (int chan = 0; chan < CHANS; chan++) begin
      if (creq_valid[chan] && creq_ready[chan]) begin
        out_taken[port_pick[chan]] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (credit_grant & ~credit_request) == '0);

  a_reclaim_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (reclaim_grant & ~reclaim_request) == '0);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {credit_request, reclaim_request, release_valid, store_valid, creq_ready}
  ));
`endif

endmodule

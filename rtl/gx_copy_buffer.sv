// Migration copy buffer

module gx_copy_buffer
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // Entry reservations of the slots, granted to the oldest slot first
    input  logic [CFG.slots-1:0][                              CFG.slots-1:0] slot_older,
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
  localparam int unsigned NEAR_CHANS = CFG.near_chans;
  localparam int unsigned CHANS = CFG.near_chans + CFG.far_chans;
  localparam int unsigned CHAN_W = gx_log2(CHANS);
  localparam int unsigned SLOT_INDEX_W = gx_log2(SLOTS);
  localparam int unsigned BANKS = 2;

  typedef struct packed {
    logic [GX_SLOT_W-1:0] slot;
    logic [GX_LINE_W-1:0] line;
  } tag_t;

  typedef struct packed {
    logic [CHAN_W-1:0]     target;
    logic [GX_CADDR_W-1:0] caddr;
    logic [GX_SLOT_W-1:0]  slot;
    logic [GX_LINE_W-1:0]  line;
  } out_t;

  if (CFG.copy_lines_near < 2 || CFG.copy_lines_far < 2 || CFG.copy_lines_near % 2 != 0
      || CFG.copy_lines_far % 2 != 0) begin : g_size_check
    $error("gx_copy_buffer: each part needs an even number of lines, at least two");
  end

  localparam int unsigned OUTS = BANKS * CHANS;
  localparam int unsigned OUT_W = gx_log2(OUTS);

  logic [OUTS-1:0] out_valid;
  logic [OUTS-1:0] out_taken;
  out_t [OUTS-1:0] out_line;
  logic [OUTS-1:0][GX_DATA_W-1:0] out_data;
  logic [CHANS-1:0][SLOTS-1:0] partition_grant;
  logic [CHANS-1:0][SLOTS-1:0] partition_reclaim;
  logic [CHANS-1:0][OUT_W-1:0] port_pick;

  // Slice of a slot number that indexes the slot arrays
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SLOT_INDEX_W-1:0] slot_index(logic [GX_SLOT_W-1:0] slot);
    return slot[SLOT_INDEX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // One part per source channel, since each channel returns at most one line
  // per cycle. A part keeps its lines on two single-port RAMs, each a ring
  // with its own output stage, so a part can offer two lines at once.
  for (genvar part = 0; part < CHANS; part++) begin : g_part
    localparam int unsigned LINES = (part < NEAR_CHANS) ? CFG.copy_lines_near : CFG.copy_lines_far;
    localparam int unsigned HALF = LINES / 2;
    localparam int unsigned RAM_DEPTH = (HALF < 2) ? 2 : HALF;
    localparam int unsigned INDEX_W = $clog2(RAM_DEPTH);
    localparam int unsigned FILL_W = $clog2(HALF + 1);
    localparam int unsigned FREE_W = $clog2(LINES + 1) + 1;
    localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(HALF - 1);
    localparam logic [FILL_W-1:0] FULL = FILL_W'(HALF);
    localparam int unsigned TARGET_BASE = (part < NEAR_CHANS) ? NEAR_CHANS : 0;
    localparam bit TARGET_SPLIT = (part < NEAR_CHANS) ? (CHANS - NEAR_CHANS == 2) : (NEAR_CHANS == 2);

    logic [FREE_W-1:0] free_count;
    logic [SLOTS-1:0] credit_candidates;
    logic [SLOTS-1:0] credit_oldest;
    logic credit_give;
    logic [SLOTS-1:0] reclaim_candidates;
    logic [SLOTS-1:0] reclaim_pick;

    logic [BANKS-1:0][FILL_W-1:0] filled;
    logic [BANKS-1:0][INDEX_W-1:0] write_index;
    logic [BANKS-1:0][INDEX_W-1:0] read_index;
    tag_t tags[BANKS][HALF];
    logic [BANKS-1:0][GX_DATA_W-1:0] ram_data;
    logic [CHAN_W-1:0] store_target;
    logic store_offset;
    logic preferred_bank;
    logic write_bank;
    logic [BANKS-1:0] read_any;
    tag_t [BANKS-1:0] head;
    logic [BANKS-1:0] head_aborted;
    logic [BANKS-1:0] head_discard;
    logic [BANKS-1:0] head_read;
    logic [BANKS-1:0] head_pop;
    logic [BANKS-1:0] bank_write;
    logic [BANKS-1:0] out_room;
    logic [BANKS-1:0] read_due;
    logic [BANKS-1:0][CHAN_W-1:0] tail_target;
    logic other_open;

    // Select the slots reserving in this part
    always_comb begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        credit_candidates[slot]  = credit_request[slot] && slot_source[slot] == CHAN_W'(part);
        reclaim_candidates[slot] = reclaim_request[slot] && slot_source[slot] == CHAN_W'(part);
      end
    end

    // Grant the oldest candidate
    // Reservations follow the age order in which the banks take tokens, so
    // the oldest page is never held back by a younger one's reservations.
    always_comb begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        credit_oldest[slot] = credit_candidates[slot];
        for (int other = 0; other < SLOTS; other++) begin
          if (credit_candidates[other] && slot_older[other][slot]) begin
            credit_oldest[slot] = 1'b0;
          end
        end
      end
    end

    assign credit_give = credit_candidates != '0 && free_count != '0;
    assign partition_grant[part] = credit_give ? credit_oldest : '0;

    // Take back one unused reservation of an aborted slot per cycle
    assign reclaim_pick = reclaim_candidates & (~reclaim_candidates + SLOTS'(1));
    assign partition_reclaim[part] = reclaim_pick;

    // Place an arriving line by its destination
    // Where the other tier has two channels, each RAM collects the lines of
    // one of them, so the two ring heads rarely wait for the same port. A
    // line goes to the other RAM when its own is full. It also goes there
    // when its own RAM has a read due and the other has none, since a write
    // would hold that read back a cycle, but only while the other RAM is
    // empty or last took a line of the same destination, which keeps the
    // rings sorted. Where the other tier has one channel, lines go to the
    // emptier RAM. Reservations keep the lines held below LINES, so one RAM
    // always has room.
    assign store_target = slot_target[slot_index(store_slot[part])];
    assign store_offset = 1'(store_target - CHAN_W'(TARGET_BASE));
    assign preferred_bank = TARGET_SPLIT ? store_offset : (filled[1] < filled[0]);
    assign other_open = filled[!preferred_bank] == '0
        || tail_target[!preferred_bank] == store_target;
    assign write_bank = (filled[preferred_bank] == FULL
        || (read_due[preferred_bank] && !read_due[!preferred_bank]
            && filled[!preferred_bank] != FULL && (other_open || !TARGET_SPLIT))) ?
        !preferred_bank : preferred_bank;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic stage_valid;
      out_t stage_line;
      logic hold_valid;
      out_t hold_line;
      logic [GX_DATA_W-1:0] hold_data;

      assign bank_write[bank] = store_valid[part] && write_bank == 1'(bank);

      // Read the head into the output stage, or drop it for an aborted slot
      // A line is read only when its output stage will be empty in the next
      // cycle, because the RAM data is valid in that cycle alone, and never
      // in a cycle that writes the RAM.
      assign read_any[bank] = filled[bank] != '0;
      assign head[bank] = tags[bank][read_index[bank]];
      assign head_aborted[bank] = slot_aborted[slot_index(head[bank].slot)];
      assign out_room[bank] = (32'(hold_valid) + 32'(stage_valid))
          == (out_taken[part*BANKS+bank] ? 1 : 0);
      assign read_due[bank] = read_any[bank] && !head_aborted[bank] && out_room[bank];
      assign head_read[bank] = read_due[bank] && !bank_write[bank];
      assign head_pop[bank] = head_discard[bank] || head_read[bank];

      gx_ram_1p #(
          .WIDTH(GX_DATA_W),
          .DEPTH(RAM_DEPTH)
      ) u_ram (
          .clk(clk),
          .enable(bank_write[bank] || head_read[bank]),
          .write(bank_write[bank]),
          .address(bank_write[bank] ? write_index[bank] : read_index[bank]),
          .write_data(store_data[part]),
          .read_data(ram_data[bank])
      );

      // Step the ring of this RAM
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          filled[bank] <= '0;
          tail_target[bank] <= '0;
          write_index[bank] <= '0;
          read_index[bank] <= '0;
        end else begin
          filled[bank] <= filled[bank] + FILL_W'(bank_write[bank]) - FILL_W'(head_pop[bank]);
          if (bank_write[bank]) begin
            write_index[bank] <= (write_index[bank] == LAST_INDEX) ? '0 : write_index[bank] + 1'b1;
            tail_target[bank] <= store_target;
          end
          if (head_pop[bank]) begin
            read_index[bank] <= (read_index[bank] == LAST_INDEX) ? '0 : read_index[bank] + 1'b1;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (bank_write[bank]) begin
          tags[bank][write_index[bank]] <= '{slot: store_slot[part], line: store_line[part]};
        end
      end

      // Register the line read this cycle, and hold it while its port waits
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_valid <= 1'b0;
          stage_line  <= '0;
          hold_valid  <= 1'b0;
          hold_line   <= '0;
        end else begin
          stage_valid <= head_read[bank];
          if (head_read[bank]) begin
            stage_line <= '{
                target: slot_target[slot_index(head[bank].slot)],
                caddr: {slot_target_page[slot_index(head[bank].slot)], head[bank].line},
                slot: head[bank].slot,
                line: head[bank].line
            };
          end
          if (hold_valid) begin
            hold_valid <= !out_taken[part*BANKS+bank] || stage_valid;
            if (out_taken[part*BANKS+bank] && stage_valid) begin
              hold_line <= stage_line;
            end
          end else begin
            hold_valid <= stage_valid && !out_taken[part*BANKS+bank];
            if (stage_valid) begin
              hold_line <= stage_line;
            end
          end
        end
      end

      always_ff @(posedge clk) begin
        if (hold_valid ? (out_taken[part*BANKS+bank] && stage_valid) : stage_valid) begin
          hold_data <= ram_data[bank];
        end
      end

      assign out_valid[part*BANKS+bank] = hold_valid || stage_valid;
      assign out_line[part*BANKS+bank]  = hold_valid ? hold_line : stage_line;
      assign out_data[part*BANKS+bank]  = hold_valid ? hold_data : ram_data[bank];

`ifndef SYNTHESIS
      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_write[bank] |-> 32'(filled[bank]) < HALF);

      a_one_access :
      assert property (@(posedge clk) disable iff (!rst_n) !(bank_write[bank] && head_read[bank]));

      a_index_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          32'(read_index[bank]) < HALF && 32'(write_index[bank]) < HALF);

      a_stage_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          hold_valid && stage_valid |-> out_taken[part*BANKS+bank]);
`endif
    end

    // Drop the head of an aborted slot without a RAM read, one per cycle
    assign head_discard[0] = read_any[0] && head_aborted[0];
    assign head_discard[1] = read_any[1] && head_aborted[1] && !head_discard[0];
    assign discard_valid[part] = head_discard != '0;
    assign discard_slot[part] = head_discard[0] ? head[0].slot : head[1].slot;

    // Count free reservations
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_count <= FREE_W'(LINES);
      end else begin
        free_count <= free_count - FREE_W'(credit_give) + FREE_W'(release_valid[part])
            + FREE_W'(reclaim_pick != '0) + FREE_W'(head_pop[0]) + FREE_W'(head_pop[1]);
      end
    end

`ifndef SYNTHESIS
    a_store_has_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        store_valid[part] |-> 32'(filled[0]) + 32'(filled[1]) < LINES);

    a_free_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) <= LINES);

    a_reservations_fit :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(free_count) + 32'(filled[0]) + 32'(filled[1]) <= LINES);

    a_one_oldest :
    assert property (@(posedge clk) disable iff (!rst_n) credit_candidates != '0 |-> $onehot(
        credit_oldest
    ));

    a_target_other_tier :
    assert property (@(posedge clk) disable iff (!rst_n)
        store_valid[part] && TARGET_SPLIT |-> 32'(store_target) - TARGET_BASE < 2);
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
  // A port keeps the output it offered until the channel takes the line, so
  // valid and data stay stable while ready is low.
  for (genvar chan = 0; chan < CHANS; chan++) begin : g_port
    logic [OUTS-1:0] request;
    logic [OUTS-1:0] arb_grant;
    logic [OUT_W-1:0] arb_index;
    logic arb_valid;
    logic lock_valid;
    logic [OUT_W-1:0] lock_index;
    logic [OUT_W-1:0] pick;
    logic transfer;

    always_comb begin
      for (int out = 0; out < OUTS; out++) begin
        request[out] = out_valid[out] && out_line[out].target == CHAN_W'(chan);
      end
    end

    gx_rr_arb #(
        .N(OUTS)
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
      creq[chan].caddr = out_line[pick].caddr;
      creq[chan].unit = GX_SRC_MIGRATE;
      creq[chan].source = {out_line[pick].slot, out_line[pick].line};
      creq[chan].data = out_data[pick];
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

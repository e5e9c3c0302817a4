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

  logic [CHANS-1:0] out_valid;
  logic [CHANS-1:0] out_taken;
  out_t [CHANS-1:0] out_line;
  logic [CHANS-1:0][GX_DATA_W-1:0] out_data;
  logic [CHANS-1:0][SLOTS-1:0] partition_grant;
  logic [CHANS-1:0][SLOTS-1:0] partition_reclaim;
  logic [CHANS-1:0][CHAN_W-1:0] port_pick;

  // Slice of a slot number that indexes the slot arrays
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SLOT_INDEX_W-1:0] slot_index(logic [GX_SLOT_W-1:0] slot);
    return slot[SLOT_INDEX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // One part per source channel, since each channel returns at most one line
  // per cycle. A part keeps its lines on two single-port RAMs, and a line that
  // arrives goes to the RAM that is not read in that cycle.
  for (genvar part = 0; part < CHANS; part++) begin : g_part
    localparam int unsigned LINES = (part < NEAR_CHANS) ? CFG.copy_lines_near : CFG.copy_lines_far;
    localparam int unsigned HALF = LINES / 2;
    localparam int unsigned RAM_DEPTH = (HALF < 2) ? 2 : HALF;
    localparam int unsigned INDEX_W = $clog2(RAM_DEPTH);
    localparam int unsigned FILL_W = $clog2(HALF + 1);
    localparam int unsigned FREE_W = $clog2(LINES + 1) + 1;
    localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(HALF - 1);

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
    logic write_bank;
    logic read_bank;
    logic read_any;
    tag_t head;
    logic head_aborted;
    logic head_pop;
    logic head_discard;
    logic head_read;
    logic [BANKS-1:0] bank_write;
    logic [BANKS-1:0] bank_read;

    logic stage_valid;
    logic stage_bank;
    out_t stage_line;
    logic hold_valid;
    out_t hold_line;
    logic [GX_DATA_W-1:0] hold_data;
    logic out_room;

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

    // Write an arriving line to the emptier RAM
    // Reservations keep the lines held below LINES when a line arrives, so the
    // emptier RAM always has room.
    assign write_bank = filled[1] < filled[0];

    // Read from the other RAM, or from the fuller one when nothing arrives
    // The fuller RAM holds a line whenever either does, so reads never wait
    // for a write.
    always_comb begin
      if (store_valid[part]) begin
        read_bank = !write_bank;
      end else begin
        read_bank = filled[1] > filled[0];
      end
      read_any = filled[read_bank] != '0;
      head = tags[read_bank][read_index[read_bank]];
    end

    // Hand the head to the output stage, or drop it for an aborted slot
    // A line is read only when the output stage will be empty in the next
    // cycle, because the RAM data is valid in that cycle alone.
    assign out_room = (32'(hold_valid) + 32'(stage_valid)) == (out_taken[part] ? 1 : 0);
    assign head_aborted = slot_aborted[slot_index(head.slot)];
    assign head_discard = read_any && head_aborted;
    assign head_read = read_any && !head_aborted && out_room;
    assign head_pop = head_discard || head_read;
    assign discard_valid[part] = head_discard;
    assign discard_slot[part] = head.slot;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign bank_write[bank] = store_valid[part] && write_bank == 1'(bank);
      assign bank_read[bank]  = head_read && read_bank == 1'(bank);

      gx_ram_1p #(
          .WIDTH(GX_DATA_W),
          .DEPTH(RAM_DEPTH)
      ) u_ram (
          .clk(clk),
          .enable(bank_write[bank] || bank_read[bank]),
          .write(bank_write[bank]),
          .address(bank_write[bank] ? write_index[bank] : read_index[bank]),
          .write_data(store_data[part]),
          .read_data(ram_data[bank])
      );

      // Step the ring of this RAM
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          filled[bank] <= '0;
          write_index[bank] <= '0;
          read_index[bank] <= '0;
        end else begin
          filled[bank] <= filled[bank] + FILL_W'(bank_write[bank])
              - FILL_W'(head_pop && read_bank == 1'(bank));
          if (bank_write[bank]) begin
            write_index[bank] <= (write_index[bank] == LAST_INDEX) ? '0 : write_index[bank] + 1'b1;
          end
          if (head_pop && read_bank == 1'(bank)) begin
            read_index[bank] <= (read_index[bank] == LAST_INDEX) ? '0 : read_index[bank] + 1'b1;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (bank_write[bank]) begin
          tags[bank][write_index[bank]] <= '{slot: store_slot[part], line: store_line[part]};
        end
      end

`ifndef SYNTHESIS
      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_write[bank] |-> 32'(filled[bank]) < HALF);

      a_one_access :
      assert property (@(posedge clk) disable iff (!rst_n) !(bank_write[bank] && bank_read[bank]));

      a_index_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          32'(read_index[bank]) < HALF && 32'(write_index[bank]) < HALF);
`endif
    end

    // Count free reservations
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_count <= FREE_W'(LINES);
      end else begin
        free_count <= free_count - FREE_W'(credit_give) + FREE_W'(release_valid[part])
            + FREE_W'(reclaim_pick != '0) + FREE_W'(head_pop);
      end
    end

    // Register the line read this cycle, and hold it while its port waits
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid <= 1'b0;
        stage_bank  <= 1'b0;
        stage_line  <= '0;
        hold_valid  <= 1'b0;
        hold_line   <= '0;
      end else begin
        stage_valid <= head_read;
        if (head_read) begin
          stage_bank <= read_bank;
          stage_line <= '{
              target: slot_target[slot_index(head.slot)],
              caddr: {slot_target_page[slot_index(head.slot)], head.line},
              slot: head.slot,
              line: head.line
          };
        end
        if (hold_valid) begin
          hold_valid <= !out_taken[part] || stage_valid;
          if (out_taken[part] && stage_valid) begin
            hold_line <= stage_line;
          end
        end else begin
          hold_valid <= stage_valid && !out_taken[part];
          if (stage_valid) begin
            hold_line <= stage_line;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (hold_valid ? (out_taken[part] && stage_valid) : stage_valid) begin
        hold_data <= ram_data[stage_bank];
      end
    end

    assign out_valid[part] = hold_valid || stage_valid;
    assign out_line[part]  = hold_valid ? hold_line : stage_line;
    assign out_data[part]  = hold_valid ? hold_data : ram_data[stage_bank];

`ifndef SYNTHESIS
    a_store_has_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        store_valid[part] |-> 32'(filled[0]) + 32'(filled[1]) < LINES);

    a_free_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) <= LINES);

    a_reservations_fit :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(free_count) + 32'(filled[0]) + 32'(filled[1]) <= LINES);

    a_stage_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        hold_valid && stage_valid |-> out_taken[part]);

    a_one_oldest :
    assert property (@(posedge clk) disable iff (!rst_n) credit_candidates != '0 |-> $onehot(
        credit_oldest
    ));

    a_fuller_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        (filled[0] != '0 || filled[1] != '0) |-> read_any);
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
        request[part] = out_valid[part] && out_line[part].target == CHAN_W'(chan);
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

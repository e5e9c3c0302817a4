// Copy supply probe

// The probe only reads the block through hierarchical names. Started with
// +copy_probe=CYCLES, it prints the lifetime of the migration slots, the waits
// of their operations at the banks and the waits of copy reads at the far
// channels, every CYCLES cycles.

/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_tb_copy_probe;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_tb_pkg::*;

  localparam int unsigned SLOTS = TB_CFG.slots;
  localparam int unsigned BANKS = TB_CFG.banks;
  localparam int unsigned CHANS = TB_CHANNELS;

  // Slot phases, in the order a migration passes them
  typedef enum int unsigned {
    PHASE_FRAME,
    PHASE_INSTALL,
    PHASE_FIRST_TOKEN,
    PHASE_TOKENS,
    PHASE_LAST_COPY,
    PHASE_COMMIT,
    PHASE_DRAIN,
    PHASES
  } phase_e;

  // Cycles of a slot that still has tokens to send
  typedef enum int unsigned {
    SEND_TAKEN,
    SEND_NO_RESERVATION,
    SEND_HOST_NOT_READY,
    SEND_OTHER_SLOT,
    SENDS
  } send_e;

  // Cycles of a bank with a migration operation at its queue head
  typedef enum int unsigned {
    HEAD_GRANTED,
    HEAD_GAP,
    HEAD_BUBBLE,
    HEAD_RELOCK,
    HEAD_VISIT,
    HEAD_NO_ROOM,
    HEADS
  } head_e;

  // Cycles of a far channel with a copy read at the head of its queue
  typedef enum int unsigned {
    READ_ISSUED,
    READ_LIMITER,
    READ_PENDING,
    READ_AR_FULL,
    READ_STARVE,
    READ_TABLE,
    READ_NO_TRACKER,
    READ_OTHER,
    READS
  } read_e;

  longint unsigned interval;
  longint unsigned window_cycles;
  longint unsigned phase_cycles[PHASES];
  longint unsigned send_cycles[SENDS];
  longint unsigned head_cycles[BANKS][HEADS];
  longint unsigned mop_offered[BANKS];
  longint unsigned mop_not_ready[BANKS];
  longint unsigned read_cycles[CHANS][READS];
  longint unsigned read_queue_empty_open[CHANS];
  longint unsigned tokens_sent[CHANS];
  longint unsigned tokens_queued[CHANS];
  longint unsigned reads_issued[CHANS];
  longint unsigned reads_returned[CHANS];
  longint unsigned writes_done[CHANS];
  longint unsigned stage_area[CHANS][4];
  longint unsigned part_empty_reserve[CHANS];
  longint unsigned part_waiting[CHANS];
  longint unsigned port_taken[CHANS];
  longint unsigned port_idle_blocked[CHANS];
  longint unsigned port_idle_empty[CHANS];
  longint unsigned busy_sum;
  longint unsigned busy_full;
  longint unsigned reads_in_flight_sum;
  longint unsigned migrations_done;
  longint unsigned lifetime_sum;
  longint unsigned start_cycle[SLOTS];
  longint signed stage_count[CHANS][4];

  // Slot state, taken from the slot's own encoding
  int unsigned slot_state[SLOTS];
  int unsigned slot_state_last[SLOTS];
  bit slot_sending[SLOTS];
  bit slot_taken[SLOTS];
  bit slot_first_token[SLOTS];
  bit slot_reserved[SLOTS];
  bit slot_request[SLOTS];
  int unsigned slot_bank[SLOTS];
  int unsigned slot_chan[SLOTS];
  int unsigned slot_tokens_out[SLOTS];

  bit head_valid[BANKS];
  bit head_grant[BANKS];
  bit head_gap[BANKS];
  bit head_bubble[BANKS];
  bit head_relock[BANKS];
  bit head_visit[BANKS];
  bit head_offer[BANKS];
  bit head_accept[BANKS];

  bit token_move[CHANS];
  bit copy_head[CHANS];
  bit copy_issue[CHANS];
  bit class_allow[CHANS];
  bit class_pending[CHANS];
  bit class_ar_room[CHANS];
  bit class_starve[CHANS];
  bit class_host_copy[CHANS];
  bit class_tracker[CHANS];
  bit class_list[CHANS];
  bit read_back[CHANS];
  bit write_back[CHANS];
  int unsigned write_slot[CHANS];
  localparam int unsigned OUTS = 2 * CHANS;

  bit part_out[OUTS];
  bit part_taken[OUTS];
  int unsigned part_target[OUTS];
  bit part_no_reserve[CHANS];
  bit port_valid[CHANS];
  bit port_ready[CHANS];

`ifndef GX_TB_LOOPBACK
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_comb begin
      slot_state[s] = int'(tb.u_dut.u_top.u_migrate.g_slot[s].u_slot.state);
      slot_sending[s] = slot_state[s] == 3
          && tb.u_dut.u_top.u_migrate.g_slot[s].u_slot.next_line != GX_LINES_PER_PAGE;
      slot_taken[s] = tb.u_dut.u_top.u_migrate.g_slot[s].u_slot.token_take;
      slot_reserved[s] = tb.u_dut.u_top.u_migrate.g_slot[s].u_slot.credit != 0;
      slot_request[s] = tb.u_dut.u_top.u_migrate.g_slot[s].u_slot.op_want;
      slot_bank[s] = tb.u_dut.u_top.u_migrate.g_slot[s].u_slot.bank;
      slot_chan[s] = tb.u_dut.u_top.u_migrate.g_slot[s].u_slot.src_chan;
      slot_tokens_out[s] = tb.u_dut.u_top.u_migrate.g_slot[s].u_slot.tokens_out;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    always_comb begin
      head_valid[b] = tb.u_dut.u_top.g_bank[b].u_bank.u_queue.mop_head_valid;
      head_grant[b] = tb.u_dut.u_top.g_bank[b].u_bank.u_queue.grant_mop;
      head_gap[b] = tb.u_dut.u_top.g_bank[b].u_bank.u_queue.mop_gap != 0
          && tb.u_dut.u_top.g_bank[b].u_bank.u_queue.host_grant_valid;
      head_bubble[b] = tb.u_dut.u_top.g_bank[b].u_bank.u_queue.bubble;
      head_relock[b] = tb.u_dut.u_top.g_bank[b].u_bank.u_queue.grant_relock;
      head_visit[b] = tb.u_dut.u_top.g_bank[b].u_bank.u_queue.grant_visit;
      head_accept[b] = tb.u_dut.u_top.g_bank[b].u_bank.u_queue.mop_accept;
    end
  end

  for (genvar o = 0; o < OUTS; o++) begin : g_out
    always_comb begin
      part_out[o] = tb.u_dut.u_top.u_migrate.u_buffer.out_valid[o];
      part_taken[o] = tb.u_dut.u_top.u_migrate.u_buffer.out_taken[o];
      part_target[o] = tb.u_dut.u_top.u_migrate.u_buffer.out_line[o].target;
    end
  end

  for (genvar c = 0; c < CHANS; c++) begin : g_chan
    always_comb begin
      token_move[c] = tb.u_dut.u_top.g_chan[c].u_chan.u_class.token_push;
      copy_head[c] = tb.u_dut.u_top.g_chan[c].u_chan.u_class.copy_read_request;
      copy_issue[c] = tb.u_dut.u_top.g_chan[c].u_chan.u_class.read_issue
          && tb.u_dut.u_top.g_chan[c].u_chan.u_class.read_pick_copy;
      class_allow[c] = tb.u_dut.u_top.g_chan[c].u_chan.u_class.read_allow;
      class_pending[c] = tb.u_dut.u_top.g_chan[c].u_chan.u_class.pending_read;
      class_ar_room[c] = tb.u_dut.u_top.g_chan[c].u_chan.u_class.ar_room;
      class_starve[c] = tb.u_dut.u_top.g_chan[c].u_chan.u_class.starve_count
          == tb.u_dut.u_top.g_chan[c].u_chan.u_class.STARVE_LIMIT;
      class_host_copy[c] = tb.u_dut.u_top.g_chan[c].u_chan.u_class.read_pick_copy;
      class_tracker[c] = tb.u_dut.u_top.g_chan[c].u_chan.u_class.copy_read_ok;
      class_list[c] = tb.u_dut.u_top.g_chan[c].u_chan.u_class.read_pick_list;
      read_back[c] = tb.u_dut.u_top.u_migrate.read_event[c];
      write_back[c] = tb.u_dut.u_top.u_migrate.write_event[c];
      write_slot[c] = tb.u_dut.u_top.u_migrate.cres_slot[c] % SLOTS;
      part_no_reserve[c] = tb.u_dut.u_top.u_migrate.u_buffer.g_part[c].free_count == 0;
      port_valid[c] = tb.u_dut.u_top.u_migrate.creq_valid[c];
      port_ready[c] = tb.u_dut.u_top.u_migrate.creq_ready[c];
    end
  end
`endif

  task automatic clear();
    window_cycles = 0;
    phase_cycles = '{default: 0};
    send_cycles = '{default: 0};
    busy_sum = 0;
    busy_full = 0;
    reads_in_flight_sum = 0;
    migrations_done = 0;
    lifetime_sum = 0;
    for (int b = 0; b < BANKS; b++) begin
      head_cycles[b]   = '{default: 0};
      mop_offered[b]   = 0;
      mop_not_ready[b] = 0;
    end
    for (int c = 0; c < CHANS; c++) begin
      read_cycles[c] = '{default: 0};
      read_queue_empty_open[c] = 0;
      tokens_sent[c] = 0;
      tokens_queued[c] = 0;
      reads_issued[c] = 0;
      reads_returned[c] = 0;
      writes_done[c] = 0;
      stage_area[c] = '{default: 0};
      part_empty_reserve[c] = 0;
      part_waiting[c] = 0;
      port_taken[c] = 0;
      port_idle_blocked[c] = 0;
      port_idle_empty[c] = 0;
    end
  endtask

  function automatic real percent(longint unsigned part, longint unsigned whole);
    return (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  function automatic real ratio(longint unsigned part, longint unsigned whole);
    return (whole == 0) ? 0.0 : real'(part) / real'(whole);
  endfunction

  // Print the window and start the counts again
  task automatic report();
    longint unsigned send_total = 0;
    for (int i = 0; i < SENDS; i++) send_total += send_cycles[i];
    note($sformatf(
         "probe: %0d cycles, %0d migrations ended, slots busy %0.2f on average, all busy %0.1f%%, mean lifetime %0.0f",
         window_cycles,
         migrations_done,
         ratio(
             busy_sum, window_cycles
         ),
         percent(
             busy_full, window_cycles
         ),
         ratio(
             lifetime_sum, migrations_done
         )
         ));
    note($sformatf(
         "probe: slot cycles a migration: frame %0.1f, install %0.1f, to first token %0.1f, tokens %0.1f, last copy %0.1f, commit %0.1f, drain %0.1f",
         ratio(
             phase_cycles[PHASE_FRAME], migrations_done
         ),
         ratio(
             phase_cycles[PHASE_INSTALL], migrations_done
         ),
         ratio(
             phase_cycles[PHASE_FIRST_TOKEN], migrations_done
         ),
         ratio(
             phase_cycles[PHASE_TOKENS], migrations_done
         ),
         ratio(
             phase_cycles[PHASE_LAST_COPY], migrations_done
         ),
         ratio(
             phase_cycles[PHASE_COMMIT], migrations_done
         ),
         ratio(
             phase_cycles[PHASE_DRAIN], migrations_done
         )
         ));
    note($sformatf(
         "probe: slot cycles with tokens left: sent %0.1f%%, no reservation %0.1f%%, host not ready at the bank %0.1f%%, another slot or kind sent %0.1f%%; copy reads in flight %0.1f on average",
         percent(
             send_cycles[SEND_TAKEN], send_total
         ),
         percent(
             send_cycles[SEND_NO_RESERVATION], send_total
         ),
         percent(
             send_cycles[SEND_HOST_NOT_READY], send_total
         ),
         percent(
             send_cycles[SEND_OTHER_SLOT], send_total
         ),
         ratio(
             reads_in_flight_sum, window_cycles
         )
         ));
    for (int b = 0; b < BANKS; b++) begin
      longint unsigned total = 0;
      for (int i = 0; i < HEADS; i++) total += head_cycles[b][i];
      note($sformatf(
           "probe: bank %0d: operation at the queue head %0.1f%% of cycles: granted %0d, gap behind an earlier grant %0d, bubble %0d, relock %0d, visit %0d, no room %0d; engine offered %0d cycles, no host ready %0d",
           b,
           percent(
               total, window_cycles
           ),
           head_cycles[b][HEAD_GRANTED],
           head_cycles[b][HEAD_GAP],
           head_cycles[b][HEAD_BUBBLE],
           head_cycles[b][HEAD_RELOCK],
           head_cycles[b][HEAD_VISIT],
           head_cycles[b][HEAD_NO_ROOM],
           mop_offered[b],
           mop_not_ready[b]
           ));
    end
    for (int c = TB_NEAR_CHANS; c < CHANS; c++) begin
      note($sformatf(
           "probe: channel %0d: %0d tokens sent, %0.3f copy reads a cycle; head waits: limiter %0d, pending %0d, AR full %0d, starve %0d, table or list %0d, no tracker %0d, other %0d; empty while open %0d",
           c,
           tokens_sent[c],
           ratio(
               reads_issued[c], window_cycles
           ),
           read_cycles[c][READ_LIMITER],
           read_cycles[c][READ_PENDING],
           read_cycles[c][READ_AR_FULL],
           read_cycles[c][READ_STARVE],
           read_cycles[c][READ_TABLE],
           read_cycles[c][READ_NO_TRACKER],
           read_cycles[c][READ_OTHER],
           read_queue_empty_open[c]
           ));
      note($sformatf(
           "probe: channel %0d: mean cycles a line: bank to copy-read queue %0.1f, in the queue %0.1f, read %0.1f, buffer and write %0.1f",
           c,
           ratio(
               stage_area[c][0], tokens_queued[c]
           ),
           ratio(
               stage_area[c][1], reads_issued[c]
           ),
           ratio(
               stage_area[c][2], reads_returned[c]
           ),
           ratio(
               stage_area[c][3], reads_returned[c]
           )
           ));
    end
    for (int c = 0; c < CHANS; c++) begin
      note($sformatf(
           "probe: copy buffer %0d: no free line %0.1f%%, output line waiting %0.1f%%; port %0d: %0.3f copy writes a cycle, idle while a part holds a line for another port %0.1f%%, idle with no line %0.1f%%",
           c,
           percent(
               part_empty_reserve[c], window_cycles
           ),
           percent(
               part_waiting[c], window_cycles
           ),
           c,
           ratio(
               port_taken[c], window_cycles
           ),
           percent(
               port_idle_blocked[c], window_cycles
           ),
           percent(
               port_idle_empty[c], window_cycles
           )
           ));
    end
    clear();
  endtask

  // Sample on the falling edge, when every probed signal has settled
  initial begin
    interval = 0;
    void'($value$plusargs("copy_probe=%d", interval));
    clear();
    for (int s = 0; s < SLOTS; s++) slot_state_last[s] = 0;
    for (int c = 0; c < CHANS; c++) stage_count[c] = '{default: 0};
  end

`ifndef GX_TB_LOOPBACK
  always @(negedge tb.clk) begin
    int unsigned busy;
    int unsigned state;
    if (interval != 0 && tb.rst_n) begin
      busy = 0;
      window_cycles++;
      for (int s = 0; s < SLOTS; s++) begin
        state = slot_state[s];
        if (state != 0) busy++;
        if (state == 1 && slot_state_last[s] == 0) begin
          start_cycle[s] = cycle;
          slot_first_token[s] = 1'b0;
        end
        case (state)
          1: phase_cycles[PHASE_FRAME]++;
          2: phase_cycles[PHASE_INSTALL]++;
          3: begin
            if (!slot_first_token[s]) phase_cycles[PHASE_FIRST_TOKEN]++;
            else if (slot_sending[s]) phase_cycles[PHASE_TOKENS]++;
            else phase_cycles[PHASE_LAST_COPY]++;
          end
          4, 5: phase_cycles[PHASE_COMMIT]++;
          6: phase_cycles[PHASE_DRAIN]++;
          default: ;
        endcase
        if (slot_taken[s]) slot_first_token[s] = 1'b1;
        if (slot_sending[s]) begin
          if (slot_taken[s]) send_cycles[SEND_TAKEN]++;
          else if (!slot_reserved[s]) send_cycles[SEND_NO_RESERVATION]++;
          else if (!tb.u_dut.u_top.u_migrate.bank_request[slot_bank[s]][s])
            send_cycles[SEND_HOST_NOT_READY]++;
          else send_cycles[SEND_OTHER_SLOT]++;
        end
        if (slot_taken[s]) begin
          tokens_sent[slot_chan[s]]++;
          stage_count[slot_chan[s]][0]++;
        end
        reads_in_flight_sum += slot_tokens_out[s];
        if (state == 0 && slot_state_last[s] != 0) begin
          migrations_done++;
          lifetime_sum += cycle - start_cycle[s];
        end
        slot_state_last[s] = state;
      end
      busy_sum += busy;
      if (busy == SLOTS) busy_full++;

      for (int b = 0; b < BANKS; b++) begin
        if (head_valid[b]) begin
          if (head_grant[b]) head_cycles[b][HEAD_GRANTED]++;
          else if (head_bubble[b]) head_cycles[b][HEAD_BUBBLE]++;
          else if (head_relock[b]) head_cycles[b][HEAD_RELOCK]++;
          else if (head_visit[b]) head_cycles[b][HEAD_VISIT]++;
          else if (head_gap[b]) head_cycles[b][HEAD_GAP]++;
          else head_cycles[b][HEAD_NO_ROOM]++;
        end
        head_offer[b] = 1'b0;
        for (int s = 0; s < SLOTS; s++) head_offer[b] |= slot_request[s] && slot_bank[s] == b;
        if (head_offer[b]) begin
          mop_offered[b]++;
          if (tb.u_dut.u_top.u_migrate.bank_request[b] == 0) mop_not_ready[b]++;
        end
      end

      for (int c = TB_NEAR_CHANS; c < CHANS; c++) begin
        if (copy_head[c]) begin
          if (copy_issue[c]) read_cycles[c][READ_ISSUED]++;
          else if (!class_allow[c]) read_cycles[c][READ_LIMITER]++;
          else if (class_pending[c]) read_cycles[c][READ_PENDING]++;
          else if (!class_ar_room[c]) read_cycles[c][READ_AR_FULL]++;
          else if (class_starve[c]) read_cycles[c][READ_STARVE]++;
          else if (!class_tracker[c]) read_cycles[c][READ_NO_TRACKER]++;
          else if (class_list[c] || !class_host_copy[c]) read_cycles[c][READ_TABLE]++;
          else read_cycles[c][READ_OTHER]++;
        end else if (class_allow[c] && !class_pending[c] && class_ar_room[c]) begin
          read_queue_empty_open[c]++;
        end
        if (token_move[c]) begin
          tokens_queued[c]++;
          stage_count[c][0]--;
          stage_count[c][1]++;
        end
        if (copy_issue[c]) begin
          reads_issued[c]++;
          stage_count[c][1]--;
          stage_count[c][2]++;
        end
        if (read_back[c]) begin
          reads_returned[c]++;
          stage_count[c][2]--;
          stage_count[c][3]++;
        end
        for (int i = 0; i < 4; i++)
        stage_area[c][i] += (stage_count[c][i] > 0) ? stage_count[c][i] : 0;
      end
      // Close the last stage on the source channel of the write's slot
      for (int c = 0; c < CHANS; c++) begin
        if (write_back[c]) stage_count[slot_chan[write_slot[c]]][3]--;
      end

      for (int c = 0; c < CHANS; c++) begin
        bit blocked;
        blocked = 1'b0;
        if (part_no_reserve[c]) part_empty_reserve[c]++;
        if ((part_out[2*c] && !part_taken[2*c]) || (part_out[2*c+1] && !part_taken[2*c+1]))
          part_waiting[c]++;
        if (port_valid[c] && port_ready[c]) port_taken[c]++;
        for (int other = 0; other < OUTS; other++) begin
          blocked |= part_out[other] && part_target[other] != c;
        end
        if (!port_valid[c]) begin
          if (blocked) port_idle_blocked[c]++;
          else port_idle_empty[c]++;
        end
      end

      if (window_cycles == interval) report();
    end
  end
`endif

endmodule

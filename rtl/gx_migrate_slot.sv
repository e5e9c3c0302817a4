// Migration slot

module gx_migrate_slot
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned SLOT = 0
) (
    input logic clk,
    input logic rst_n,

    input logic fatal,
    input logic retry_tick,

    // Allocation and destination frame
    input logic                                                   allocate,
    input gx_mreq_t                                               request,
    input logic                                                   frame_grant,
    input logic     [                             GX_FRAME_W-1:0] frame,
    input logic     [gx_log2(CFG.near_chans + CFG.far_chans)-1:0] frame_chan,
    input logic     [                             GX_CPAGE_W-1:0] frame_cpage,

    // Operation offered to the page's bank and the bank events
    output logic                    op_want,
    output gx_mop_t                 op,
    input  logic                    op_take,
    input  logic    [CFG.banks-1:0] mev_valid,
    input  gx_mev_t [CFG.banks-1:0] mev,

    // Copy results and held halves of every channel
    input logic        [CFG.near_chans+CFG.far_chans-1:0]                read_event,
    input logic        [CFG.near_chans+CFG.far_chans-1:0]                write_event,
    input logic        [CFG.near_chans+CFG.far_chans-1:0][GX_SLOT_W-1:0] cres_slot,
    input logic        [CFG.near_chans+CFG.far_chans-1:0][GX_LINE_W-1:0] cres_line,
    input gx_cstatus_e [CFG.near_chans+CFG.far_chans-1:0]                cres_status,
    input logic        [CFG.near_chans+CFG.far_chans-1:0]                held_done_valid,
    input logic        [CFG.near_chans+CFG.far_chans-1:0][GX_SLOT_W-1:0] held_done_slot,
    input logic        [CFG.near_chans+CFG.far_chans-1:0]                discard_valid,
    input logic        [CFG.near_chans+CFG.far_chans-1:0][GX_SLOT_W-1:0] discard_slot,

    // Copy buffer reservations
    output logic credit_request,
    input  logic credit_grant,
    output logic reclaim_request,
    input  logic reclaim_grant,

    // Outcome and freed frame
    output logic             report,
    output gx_mdone_status_e report_status,
    input  logic             report_taken,
    output logic             release_frame,
    output logic             release_deferred,
    output gx_frame_t        release_value,
    input  logic             release_taken,

    // Record seen by the engine
    output logic                                                          slot_free,
    output logic                                                          slot_busy,
    output logic                                                          slot_waiting,
    output logic                                                          slot_copying,
    output logic            [                              GX_HOST_W-1:0] slot_host,
    output logic            [                         GX_POOL_PAGE_W-1:0] slot_page,
    output gx_mreq_reason_e                                               slot_reason,
    output gx_tier_e                                                      slot_dst_tier,
    output logic            [                     gx_log2(CFG.banks)-1:0] slot_bank,
    output logic            [gx_log2(CFG.near_chans + CFG.far_chans)-1:0] slot_src_chan,
    output logic            [gx_log2(CFG.near_chans + CFG.far_chans)-1:0] slot_dst_chan,
    output logic            [                             GX_CPAGE_W-1:0] slot_dst_cpage,
    output logic                                                          slot_aborted,
    output gx_slot_view_t                                                 view
);

  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned NEAR_CHANS = CFG.near_chans;
  localparam int unsigned FAR_CHANS = CFG.far_chans;
  localparam int unsigned CHANS = NEAR_CHANS + FAR_CHANS;
  localparam int unsigned CHAN_W = gx_log2(CHANS);
  localparam int unsigned BANK_W = gx_log2(BANKS);
  localparam int unsigned LINES = GX_LINES_PER_PAGE;
  localparam int unsigned LINE_COUNT_W = GX_LINE_W + 1;
  localparam int unsigned OUTSTANDING_W = LINE_COUNT_W + 1;
  localparam int unsigned CREDIT_MAX = 2;
  localparam int unsigned CREDIT_W = 2;
  localparam int unsigned HELD_W = $clog2(2 * CFG.xq_depth + 1) + 1;
  localparam int unsigned HELD_DONE_W = $clog2(CHANS + 1);
  localparam logic [LINE_COUNT_W-1:0] ALL_LINES = LINE_COUNT_W'(LINES);
  localparam logic [GX_SLOT_W-1:0] SLOT_NUMBER = GX_SLOT_W'(SLOT);

  typedef enum logic [2:0] {
    SLOT_FREE    = 3'd0,
    SLOT_FRAME   = 3'd1,
    SLOT_INSTALL = 3'd2,
    SLOT_COPY    = 3'd3,
    SLOT_COMMIT  = 3'd4,
    SLOT_ABORT   = 3'd5,
    SLOT_DRAIN   = 3'd6
  } slot_state_e;

  slot_state_e state;
  logic [GX_POOL_PAGE_W-1:0] page;
  logic [GX_HOST_W-1:0] host;
  gx_mreq_reason_e reason;
  gx_tier_e dst_tier;
  logic [GX_FRAME_W-1:0] dst_frame;
  logic [CHAN_W-1:0] dst_chan;
  logic [GX_CPAGE_W-1:0] dst_cpage;
  gx_tier_e src_tier;
  logic [GX_FRAME_W-1:0] src_frame;
  logic [CHAN_W-1:0] src_chan;
  logic [BANK_W-1:0] bank;
  logic active;
  logic aborted;
  logic [LINES-1:0] copying;
  logic [LINES-1:0] copied;
  logic op_sent;
  logic retry_wait;
  logic [LINE_COUNT_W-1:0] next_line;
  logic [LINE_COUNT_W-1:0] unreserved;
  logic [CREDIT_W-1:0] credit;
  logic [OUTSTANDING_W-1:0] tokens_out;
  logic [OUTSTANDING_W-1:0] writes_out;
  logic [HELD_W-1:0] held;
  logic release_source;

  // verilator lint_off UNUSEDSIGNAL
  // The migrating and access bits of an event entry are not needed.
  gx_mev_t event_in;
  // verilator lint_on UNUSEDSIGNAL
  logic event_hit;
  logic token_take;
  logic quiet;
  logic all_copied;
  logic read_hit;
  logic read_stored;
  logic write_hit;
  logic write_ok;
  logic copy_error;
  logic discard_hit;
  logic [HELD_DONE_W-1:0] held_done_count;
  logic [LINES-1:0] token_mask;
  logic [LINES-1:0] copied_mask;

  // Bank of the page's table line
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BANK_W-1:0] bank_of(logic [5:0] tline_low);
    logic [1:0] hash;
    hash = tline_low[1:0] ^ tline_low[3:2] ^ tline_low[5:4];
    return (BANKS == 1) ? '0 : hash[BANK_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Channel that holds a frame
  function automatic logic [CHAN_W-1:0] chan_of(gx_tier_e tier, logic frame_low);
    logic [CHAN_W-1:0] chan;
    chan = '0;
    if (tier == GX_TIER_NEAR) begin
      chan[0] = (NEAR_CHANS == 2) && frame_low;
    end else begin
      chan[0] = (FAR_CHANS == 2) && frame_low;
      chan = chan + CHAN_W'(NEAR_CHANS);
    end
    return chan;
  endfunction

  // Pick the events of this slot
  // Every operation of the slot passes the page's bank and every copy uses its
  // source or destination channel, so each event has one place to look.
  always_comb begin
    event_in = mev[bank];
    event_hit = mev_valid[bank] && event_in.slot == SLOT_NUMBER;

    read_hit = read_event[src_chan] && cres_slot[src_chan] == SLOT_NUMBER;
    read_stored = read_hit && cres_status[src_chan] == GX_CRES_OKAY && state == SLOT_COPY;

    write_hit = write_event[dst_chan] && cres_slot[dst_chan] == SLOT_NUMBER;
    write_ok = cres_status[dst_chan] == GX_CRES_OKAY;

    copy_error = (read_hit && cres_status[src_chan] == GX_CRES_ERROR) || (write_hit && !write_ok);

    held_done_count = '0;
    discard_hit = 1'b0;
    for (int chan = 0; chan < CHANS; chan++) begin
      held_done_count += HELD_DONE_W'(held_done_valid[chan] && held_done_slot[chan] == SLOT_NUMBER);
      discard_hit |= discard_valid[chan] && discard_slot[chan] == SLOT_NUMBER;
    end

    token_mask = (event_hit && event_in.kind == GX_MEV_TOKEN) ? LINES'(1) << event_in.line : '0;
    copied_mask = (write_hit && write_ok && state == SLOT_COPY) ?
        LINES'(1) << cres_line[dst_chan] : '0;
  end

  // Offer the next operation
  always_comb begin
    all_copied = &copied;
    quiet = tokens_out == '0 && writes_out == '0 && credit == '0;
    case (state)
      SLOT_INSTALL: op_want = !op_sent;
      SLOT_COPY: op_want = credit != '0 && next_line != ALL_LINES;
      SLOT_COMMIT: op_want = !op_sent && !retry_wait;
      SLOT_ABORT: op_want = !op_sent && !retry_wait && quiet;
      default: op_want = 1'b0;
    endcase

    op = '0;
    op.slot = SLOT_NUMBER;
    op.host = host;
    op.page = page;
    op.dst_tier = dst_tier;
    case (state)
      SLOT_INSTALL: op.kind = GX_MOP_INSTALL;
      SLOT_COPY: begin
        op.kind = GX_MOP_TOKEN;
        op.line = next_line[GX_LINE_W-1:0];
      end
      SLOT_COMMIT: op.kind = GX_MOP_COMMIT;
      default: op.kind = GX_MOP_ABORT;
    endcase
  end

  assign token_take = op_take && state == SLOT_COPY;

  // Step the slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SLOT_FREE;
      page <= '0;
      host <= '0;
      reason <= GX_MREQ_PROMOTE;
      dst_tier <= GX_TIER_NEAR;
      dst_frame <= '0;
      dst_chan <= '0;
      dst_cpage <= '0;
      src_tier <= GX_TIER_NEAR;
      src_frame <= '0;
      src_chan <= '0;
      bank <= '0;
      active <= 1'b0;
      aborted <= 1'b0;
      report <= 1'b0;
      report_status <= GX_MDONE_REFUSED;
      release_frame <= 1'b0;
      release_source <= 1'b0;
      release_deferred <= 1'b0;
    end else begin
      if (report_taken) begin
        report <= 1'b0;
      end
      if (release_taken) begin
        release_frame <= 1'b0;
      end

      case (state)
        SLOT_FREE: begin
          if (allocate) begin
            state <= SLOT_FRAME;
            page <= request.page;
            host <= request.host;
            reason <= request.reason;
            dst_tier <= request.dst_tier;
            bank <= bank_of(request.page[GX_SLOT_IN_TLINE_W+:6]);
          end
        end

        SLOT_FRAME: begin
          if (fatal) begin
            state <= SLOT_DRAIN;
            report <= 1'b1;
            report_status <= GX_MDONE_REFUSED;
          end else if (frame_grant) begin
            state <= SLOT_INSTALL;
            dst_frame <= frame;
            dst_chan <= frame_chan;
            dst_cpage <= frame_cpage;
          end
        end

        SLOT_INSTALL: begin
          if (event_hit) begin
            if (event_in.kind == GX_MEV_INSTALLED) begin
              state <= SLOT_COPY;
              active <= 1'b1;
              src_tier <= event_in.entry.tier;
              src_frame <= event_in.entry.frame;
              src_chan <= chan_of(event_in.entry.tier, event_in.entry.frame[0]);
            end else begin
              // A failed install never exposed the frame, so it goes straight
              // back to its stack.
              state <= SLOT_DRAIN;
              report <= 1'b1;
              report_status <= (event_in.kind == GX_MEV_INSTALL_FAIL
                  && event_in.entry.tier == dst_tier) ? GX_MDONE_IN_PLACE : GX_MDONE_REFUSED;
              release_frame <= 1'b1;
              release_source <= 1'b0;
              release_deferred <= 1'b0;
            end
          end
        end

        SLOT_COPY: begin
          if (copy_error) begin
            state   <= SLOT_ABORT;
            aborted <= 1'b1;
          end else if (all_copied) begin
            state <= SLOT_COMMIT;
          end
        end

        SLOT_COMMIT: begin
          if (event_hit && event_in.kind == GX_MEV_COMMITTED) begin
            state <= SLOT_DRAIN;
            active <= 1'b0;
            report <= 1'b1;
            report_status <= GX_MDONE_COMMITTED;
            release_frame <= 1'b1;
            release_source <= 1'b1;
            release_deferred <= 1'b1;
          end
        end

        SLOT_ABORT: begin
          if (event_hit && event_in.kind == GX_MEV_ABORTED) begin
            state <= SLOT_DRAIN;
            active <= 1'b0;
            report <= 1'b1;
            report_status <= GX_MDONE_ABORTED;
            release_frame <= 1'b1;
            release_source <= 1'b0;
            release_deferred <= 1'b1;
          end
        end

        SLOT_DRAIN: begin
          if (!report && !release_frame && held == '0) begin
            state   <= SLOT_FREE;
            aborted <= 1'b0;
          end
        end

        default: state <= SLOT_FREE;
      endcase
    end
  end

  // Track the operation in flight and its retry
  // A commit or abort whose table line could not be fetched is sent again at
  // the next retry tick, because a later fetch of the line can succeed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_sent <= 1'b0;
      retry_wait <= 1'b0;
    end else begin
      if (op_take && !token_take) begin
        op_sent <= 1'b1;
      end else if (event_hit && event_in.kind != GX_MEV_TOKEN && event_in.kind != GX_MEV_HELD) begin
        op_sent <= 1'b0;
      end
      if (event_hit && event_in.kind == GX_MEV_FETCH_ERROR
          && (state == SLOT_COMMIT || state == SLOT_ABORT)) begin
        retry_wait <= 1'b1;
      end else if (retry_tick) begin
        retry_wait <= 1'b0;
      end
    end
  end

  // Count tokens, reservations, copies and held halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_line <= '0;
      unreserved <= '0;
      credit <= '0;
      tokens_out <= '0;
      writes_out <= '0;
      held <= '0;
    end else if (state == SLOT_FREE) begin
      next_line <= '0;
      unreserved <= ALL_LINES;
      credit <= '0;
      tokens_out <= '0;
      writes_out <= '0;
      held <= '0;
    end else begin
      next_line <= next_line + LINE_COUNT_W'(token_take);
      unreserved <= unreserved - LINE_COUNT_W'(credit_grant);
      credit <= credit + CREDIT_W'(credit_grant) - CREDIT_W'(token_take) - CREDIT_W'(reclaim_grant);
      tokens_out <= tokens_out + OUTSTANDING_W'(token_take) - OUTSTANDING_W'(read_hit);
      writes_out <= writes_out + OUTSTANDING_W'(read_stored) - OUTSTANDING_W'(write_hit)
          - OUTSTANDING_W'(discard_hit);
      held <= held + ((event_hit && event_in.kind == GX_MEV_HELD) ? HELD_W'(2) : '0)
          - HELD_W'(held_done_count);
    end
  end

  // Record the copy state of every line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copying <= '0;
      copied  <= '0;
    end else if (state == SLOT_FREE) begin
      copying <= '0;
      copied  <= '0;
    end else begin
      copying <= (copying | token_mask) & ~copied_mask;
      copied  <= copied | copied_mask;
    end
  end

  // Reserve copy buffer entries while lines are left
  assign credit_request = state == SLOT_COPY && unreserved != '0 && 32'(credit) < CREDIT_MAX;
  assign reclaim_request = state == SLOT_ABORT && credit != '0;

  // Show the record
  assign release_value.tier = release_source ? src_tier : dst_tier;
  assign release_value.frame = release_source ? src_frame : dst_frame;
  assign slot_free = state == SLOT_FREE;
  assign slot_busy = state != SLOT_FREE && state != SLOT_DRAIN;
  assign slot_waiting = state == SLOT_FRAME;
  assign slot_copying = state == SLOT_COPY;
  assign slot_host = host;
  assign slot_page = page;
  assign slot_reason = reason;
  assign slot_dst_tier = dst_tier;
  assign slot_bank = bank;
  assign slot_src_chan = src_chan;
  assign slot_dst_chan = dst_chan;
  assign slot_dst_cpage = dst_cpage;
  assign slot_aborted = aborted;

  always_comb begin
    view.active = active;
    view.aborted = aborted;
    view.host = host;
    view.page = page;
    view.src_tier = src_tier;
    view.src_frame = src_frame;
    view.dst_tier = dst_tier;
    view.dst_frame = dst_frame;
    view.copying = copying;
    view.copied = copied;
  end

`ifndef SYNTHESIS
  logic event_unexpected;
  logic count_broken;

  always_comb begin
    case (event_in.kind)
      GX_MEV_INSTALLED, GX_MEV_INSTALL_FAIL: event_unexpected = !(state == SLOT_INSTALL && op_sent);
      GX_MEV_TOKEN:
      event_unexpected = !(state == SLOT_COPY || state == SLOT_ABORT)
          || copying[event_in.line] || copied[event_in.line];
      GX_MEV_COMMITTED: event_unexpected = !(state == SLOT_COMMIT && op_sent);
      GX_MEV_ABORTED: event_unexpected = !(state == SLOT_ABORT && op_sent);
      GX_MEV_HELD: event_unexpected = !active;
      GX_MEV_FETCH_ERROR: event_unexpected = !op_sent;
      default: event_unexpected = 1'b1;
    endcase
    count_broken = (token_take && credit == '0) || (credit_grant && unreserved == '0)
        || (reclaim_grant && credit == '0) || (read_hit && tokens_out == '0)
        || (write_hit && writes_out == '0)
        || (discard_hit && write_hit && writes_out < OUTSTANDING_W'(2));
  end

  a_event_expected :
  assert property (@(posedge clk) disable iff (!rst_n) event_hit |-> !event_unexpected);

  a_counts_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) !count_broken);

  a_held_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_hit && event_in.kind == GX_MEV_HELD |-> 32'(held) + 2 < (1 << HELD_W));

  a_held_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(held) + ((event_hit && event_in.kind == GX_MEV_HELD) ? 2 : 0) >= 32'(held_done_count));

  a_commit_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) state == SLOT_COMMIT |-> quiet && !aborted);

  a_abort_op_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) op_take && state == SLOT_ABORT |-> quiet);

  a_op_take_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) op_take |-> op_want);

  a_free_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == SLOT_FREE |-> !active && held == '0 && !report && !release_frame);

  a_allocate_free :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> state == SLOT_FREE);

  a_active_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      active |-> state inside {SLOT_COPY, SLOT_COMMIT, SLOT_ABORT});
`endif

endmodule

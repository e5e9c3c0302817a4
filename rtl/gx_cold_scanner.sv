// Cold scanner

module gx_cold_scanner
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input gx_regs_t regs,
    input logic init_done,
    // Visits to the remap banks
    output logic [CFG.banks-1:0] scan_valid,
    input logic [CFG.banks-1:0] scan_ready,
    output gx_scan_t scan,
    input logic [CFG.banks-1:0] scan_done_valid,
    input gx_scan_result_t [CFG.banks-1:0] scan_done,
    // Coldest candidate of each host
    output logic [CFG.hosts-1:0] cold_valid,
    output gx_cold_entry_t [CFG.hosts-1:0] cold_head,
    input logic [CFG.hosts-1:0] cold_take
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned HOST_PAD = 2 ** GX_HOST_W;
  localparam int unsigned SLOT_W = GX_SLOT_IN_TLINE_W;
  localparam int unsigned INTERVAL_W = $bits(regs.scan_interval);
  // Line positions and range ends, with room for a page sum past the pool
  localparam int unsigned SPAN_W = GX_POOL_PAGE_W + 2 - SLOT_W;
  localparam logic [SPAN_W-1:0] LINE_LIMIT_MAX = SPAN_W'(1) << GX_TLINE_W;
  localparam logic [GX_POOL_PAGE_W+1:0] SLOT_ROUND = (GX_POOL_PAGE_W + 2)'(2 ** SLOT_W - 1);

  typedef enum logic [1:0] {
    WALK_LOOK,
    WALK_PICK,
    WALK_WAIT
  } walk_state_e;

  if (BANKS != 1 && BANKS != 4) begin : g_bank_check
    $error("gx_cold_scanner: the bank hash supports 1 or 4 banks");
  end
  if (HOSTS < 1 || HOSTS > GX_MAX_HOSTS) begin : g_hosts_check
    $error("gx_cold_scanner: hosts must be 1 to %0d", GX_MAX_HOSTS);
  end

  // Bank of a table line, as the decoder hashes it
  function automatic logic [BANK_W-1:0] bank_of(logic [5:0] line_bits);
    return BANK_W'(gx_bank_of(line_bits, BANKS));
  endfunction

  // Registered settings
  logic [INTERVAL_W-1:0] interval;
  logic enabled;
  logic init_seen;
  logic [SPAN_W-1:0] line_limit;
  logic [SPAN_W-1:0] range_first[HOSTS];
  logic [SPAN_W-1:0] range_end[HOSTS];

  // Layout in table lines
  logic [GX_POOL_PAGE_W+1:0] limit_page;
  logic [SPAN_W-1:0] line_limit_next;
  logic [GX_POOL_PAGE_W+1:0] first_page[HOSTS];
  logic [GX_POOL_PAGE_W+1:0] end_page[HOSTS];
  logic [SPAN_W-1:0] range_first_next[HOSTS];
  logic [SPAN_W-1:0] range_end_next[HOSTS];
  logic layout_change;
  logic restart;

  // Walker
  walk_state_e walk_state;
  logic [SPAN_W-1:0] line;
  logic [HOSTS-1:0] owned;
  logic [HOSTS-1:0] ahead;
  logic past_end;
  logic [GX_HOST_W-1:0] owner;
  logic [GX_HOST_W-1:0] owner_pick;
  logic [SPAN_W-1:0] jump_line;

  // Visit in flight and pacing
  logic offer;
  logic accept;
  logic in_flight;
  logic awaiting_result;
  logic [INTERVAL_W-1:0] elapsed;
  logic pace_met;

  // Result to the lists
  logic result_valid;
  logic [GX_ENTRIES_PER_TLINE-1:0] result_cold;
  logic result_done;

  // Convert the pool and the host ranges to table lines
  // A line belongs to a range when its first page does, so a range covers lines
  // ceil(base / 16) to ceil((base + pages) / 16) - 1.
  always_comb begin
    limit_page = {1'b0, regs.pool_pages} + SLOT_ROUND;
    line_limit_next = SPAN_W'(limit_page >> SLOT_W);
    if (line_limit_next > LINE_LIMIT_MAX) begin
      line_limit_next = LINE_LIMIT_MAX;
    end
    for (int h = 0; h < HOSTS; h++) begin
      first_page[h] = {2'b0, regs.host[h].pool_base} + SLOT_ROUND;
      end_page[h] = {2'b0, regs.host[h].pool_base} + {1'b0, regs.host[h].pool_pages} + SLOT_ROUND;
      range_first_next[h] = SPAN_W'(first_page[h] >> SLOT_W);
      range_end_next[h] = SPAN_W'(end_page[h] >> SLOT_W);
    end
  end

  // Restart the sweep on a new layout or a finished table-init
  always_comb begin
    layout_change = (line_limit_next != line_limit);
    for (int h = 0; h < HOSTS; h++) begin
      if (range_first_next[h] != range_first[h] || range_end_next[h] != range_end[h]) begin
        layout_change = 1'b1;
      end
    end
  end

  assign restart = layout_change || (init_done && !init_seen);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval <= '0;
      enabled <= 1'b0;
      init_seen <= 1'b0;
      line_limit <= '0;
      for (int h = 0; h < HOSTS; h++) begin
        range_first[h] <= '0;
        range_end[h]   <= '0;
      end
    end else begin
      interval <= regs.scan_interval;
      enabled <= (regs.scan_interval != '0) && init_done;
      init_seen <= init_done;
      line_limit <= line_limit_next;
      for (int h = 0; h < HOSTS; h++) begin
        range_first[h] <= range_first_next[h];
        range_end[h]   <= range_end_next[h];
      end
    end
  end

  // Pick the owner, the lowest host of overlapping ranges
  always_comb begin
    owner_pick = '0;
    for (int h = HOSTS - 1; h >= 0; h--) begin
      if (owned[h]) begin
        owner_pick = GX_HOST_W'(h);
      end
    end
  end

  // Find the nearest range start ahead of the line
  always_comb begin
    logic [SPAN_W-1:0] start[2*HOST_PAD];
    logic start_valid[2*HOST_PAD];
    start[0] = '0;
    start_valid[0] = 1'b0;
    for (int i = 0; i < HOST_PAD; i++) begin
      start[HOST_PAD+i] = '0;
      start_valid[HOST_PAD+i] = 1'b0;
    end
    for (int h = 0; h < HOSTS; h++) begin
      start[HOST_PAD+h] = range_first[h];
      start_valid[HOST_PAD+h] = ahead[h];
    end
    for (int i = HOST_PAD - 1; i >= 1; i--) begin
      if (start_valid[2*i+1] && (!start_valid[2*i] || start[2*i+1] < start[2*i])) begin
        start[i] = start[2*i+1];
      end else begin
        start[i] = start[2*i];
      end
      start_valid[i] = start_valid[2*i] || start_valid[2*i+1];
    end
    jump_line = start[1];
  end

  assign pace_met = ({1'b0, elapsed} + (INTERVAL_W + 1)'(1)) >= {1'b0, interval};
  assign offer = (walk_state == WALK_WAIT) && enabled && !in_flight && pace_met && !restart;
  assign accept = (scan_valid & scan_ready) != '0;

  // Walk the table lines
  // The walker stands still while stopped, so a stop keeps its place in the sweep.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state <= WALK_LOOK;
      line <= '0;
      owned <= '0;
      ahead <= '0;
      past_end <= 1'b0;
      owner <= '0;
    end else if (restart) begin
      walk_state <= WALK_LOOK;
      line <= '0;
    end else begin
      case (walk_state)
        WALK_LOOK: begin
          past_end <= (line >= line_limit);
          for (int h = 0; h < HOSTS; h++) begin
            owned[h] <= (line >= range_first[h]) && (line < range_end[h]);
            ahead[h] <= (line < range_first[h]) && (range_first[h] < range_end[h]);
          end
          if (enabled) begin
            walk_state <= WALK_PICK;
          end
        end
        WALK_PICK: begin
          walk_state <= WALK_LOOK;
          if (enabled) begin
            if (past_end) begin
              line <= '0;
            end else if (owned != '0) begin
              owner <= owner_pick;
              walk_state <= WALK_WAIT;
            end else if (ahead != '0) begin
              line <= jump_line;
            end else begin
              line <= '0;
            end
          end
        end
        WALK_WAIT: begin
          if (!enabled) begin
            walk_state <= WALK_LOOK;
          end else if (offer) begin
            line <= line + SPAN_W'(1);
            walk_state <= WALK_LOOK;
          end
        end
        default: walk_state <= WALK_LOOK;
      endcase
    end
  end

  // Offer the visit and keep it until its result is applied
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid <= '0;
      scan <= '0;
      in_flight <= 1'b0;
      awaiting_result <= 1'b0;
      elapsed <= '1;
    end else begin
      if (offer) begin
        scan_valid <= BANKS'(1) << bank_of(line[5:0]);
        scan.host  <= owner;
        scan.tline <= line[GX_TLINE_W-1:0];
        in_flight  <= 1'b1;
      end else if (accept) begin
        scan_valid <= '0;
        awaiting_result <= 1'b1;
      end
      if (result_valid) begin
        awaiting_result <= 1'b0;
      end
      if (result_done) begin
        in_flight <= 1'b0;
      end

      // Count cycles since the last start
      if (accept) begin
        elapsed <= INTERVAL_W'(1);
      end else if (elapsed != '1) begin
        elapsed <= elapsed + INTERVAL_W'(1);
      end
    end
  end

  // Merge the result of the visited bank
  always_comb begin
    result_cold = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (scan_done_valid[b]) begin
        result_cold |= scan_done[b].cold;
      end
    end
  end

  assign result_valid = awaiting_result && (scan_done_valid != '0);

  gx_cold_lists #(
      .CFG(CFG)
  ) lists (
      .clk(clk),
      .rst_n(rst_n),
      .result_valid(result_valid),
      .result_host(scan.host),
      .result_tline(scan.tline),
      .result_cold(result_cold),
      .result_done(result_done),
      .cold_valid(cold_valid),
      .cold_head(cold_head),
      .cold_take(cold_take)
  );

`ifndef SYNTHESIS
  logic offer_stalled;
  logic offer_bank_ok;
  logic [BANK_W-1:0] visit_bank;

  assign offer_stalled = (scan_valid != '0) && !accept;
  assign visit_bank = bank_of(scan.tline[5:0]);
  assign offer_bank_ok = (scan_valid == '0) || scan_valid[visit_bank];

  a_scan_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(scan_valid));

  a_scan_bank :
  assert property (@(posedge clk) disable iff (!rst_n) offer_bank_ok);

  a_scan_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) offer_stalled |=> $stable(scan_valid));

  a_scan_hold :
  assert property (@(posedge clk) disable iff (!rst_n) offer_stalled |=> $stable(scan));

  a_one_visit :
  assert property (@(posedge clk) disable iff (!rst_n) (scan_valid != '0) |-> !awaiting_result);

  a_done_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(scan_done_valid));

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) (scan_done_valid != '0) |-> awaiting_result);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {scan_ready, scan_done_valid, cold_take, init_done}
  ));

  for (genvar b = 0; b < BANKS; b++) begin : g_done_checks
    logic done_matches;
    assign done_matches = scan_done[b].host == scan.host && scan_done[b].tline == scan.tline &&
        visit_bank == BANK_W'(b);

    a_done_matches :
    assert property (@(posedge clk) disable iff (!rst_n) scan_done_valid[b] |-> done_matches);

    a_error_not_cold :
    assert property (@(posedge clk) disable iff (!rst_n)
      scan_done_valid[b] && scan_done[b].error |-> scan_done[b].cold == '0);
  end
`endif

endmodule

// Hot-page tracker

module gx_hot_tracker
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input gx_regs_t regs,
    input logic epoch_advance,
    // Far accesses from the translation stages
    input logic [CFG.banks-1:0] touch_valid,
    input gx_touch_t [CFG.banks-1:0] touch,
    // Candidate reads, answered two cycles later
    input logic cand_read_valid,
    input logic [GX_HOST_W-1:0] cand_read_host,
    input logic [5:0] cand_read_index,
    output logic cand_data_valid,
    output logic [GX_HOST_W-1:0] cand_data_host,
    output logic [5:0] cand_data_index,
    output gx_hot_entry_t cand_data,
    // Entry removal after a promotion ends
    input logic forget_valid,
    input logic [GX_HOST_W-1:0] forget_host,
    input logic [GX_POOL_PAGE_W-1:0] forget_page,
    // Histograms of the finished epoch, and samples dropped this cycle
    output logic [CFG.hosts-1:0][GX_HIST_BINS-1:0][GX_HIST_W-1:0] hist,
    output logic [2:0] sample_drops
);

  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned FAR = CFG.far_chans;
  localparam int unsigned ENTRIES = CFG.candidates;
  localparam int unsigned INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned FAR_W = (FAR > 1) ? $clog2(FAR) : 1;
  localparam int unsigned HOST_INDEX_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam int unsigned LFSR_W = 32;
  localparam int unsigned MASK_W = 15;
  localparam int unsigned DROPS_W = 3;
  localparam logic [GX_HIST_W-1:0] BIN_MAX = '1;

  // A sample reaches the merge stage five cycles after its touch, so the
  // forgets of the last five cycles are kept beside the one arriving now. The
  // same forgets hide the answers of reads that took the entry before the
  // table cleared it.
  localparam int unsigned LATE_FORGETS = 5;
  localparam int unsigned RECENT_FORGETS = LATE_FORGETS + 1;

  typedef logic [HOSTS-1:0][ENTRIES-1:0] host_entries_t;

  if (BANKS < 1 || BANKS > 4) begin : g_banks_check
    $error("gx_hot_tracker: banks must be 1 to 4");
  end
  if (FAR < 1 || FAR > GX_MAX_CHANS) begin : g_far_check
    $error("gx_hot_tracker: far_chans must be 1 to %0d", GX_MAX_CHANS);
  end
  if (HOSTS < 1 || HOSTS > GX_MAX_HOSTS) begin : g_hosts_check
    $error("gx_hot_tracker: hosts must be 1 to %0d", GX_MAX_HOSTS);
  end
  if (ENTRIES > 64) begin : g_entries_check
    $error("gx_hot_tracker: candidates must fit the 6-bit read index");
  end
  if (BANKS + FAR - 2 >= 2 ** DROPS_W) begin : g_drops_check
    $error("gx_hot_tracker: sample_drops is too narrow for this build");
  end

  function automatic logic [DROPS_W-1:0] count_ones(logic [GX_MAX_HOSTS-1:0] flags);
    logic [DROPS_W-1:0] count = '0;
    for (int i = 0; i < GX_MAX_HOSTS; i++) begin
      count += DROPS_W'(flags[i]);
    end
    return count;
  endfunction

  // Sampling
  logic [BANKS-1:0][LFSR_W-1:0] lfsr_value;
  logic [BANKS-1:0][MASK_W-1:0] draw;
  logic [MASK_W-1:0] sample_mask;
  logic [BANKS-1:0] sampled;

  // Touches that were sampled
  logic [BANKS-1:0] taken;
  gx_touch_t [BANKS-1:0] taken_touch;
  logic epoch_start;

  // One sample per sketch
  logic [FAR-1:0][BANKS-1:0] request;
  logic [FAR-1:0][BANKS-1:0] grant;
  logic [FAR-1:0][BANK_W-1:0] grant_index;
  logic [FAR-1:0] grant_valid;
  logic [DROPS_W-1:0] select_drops;

  // Estimates
  logic [FAR-1:0] estimate_valid;
  logic [FAR-1:0][GX_HOST_W-1:0] estimate_host;
  logic [FAR-1:0][GX_POOL_PAGE_W-1:0] estimate_page;
  logic [FAR-1:0][GX_SKETCH_W-1:0] estimate;
  logic [FAR-1:0] estimate_start;
  logic [FAR-1:0][GX_HIST_BINS-1:0] estimate_bin;

  // Histograms of the current epoch
  logic [HOSTS-1:0][GX_HIST_BINS-1:0][GX_HIST_W-1:0] current;
  logic [HOSTS-1:0][GX_HIST_BINS-1:0][FAR_W:0] bin_add;

  // One sample per candidate table
  logic [FAR_W-1:0] turn;
  logic [HOSTS-1:0][FAR-1:0] offer;
  logic [HOSTS-1:0] table_valid;
  logic [HOSTS-1:0][GX_POOL_PAGE_W-1:0] table_page;
  logic [HOSTS-1:0][GX_SKETCH_W-1:0] table_estimate;
  logic [DROPS_W-1:0] merge_drops;
  logic [FAR-1:0] estimate_stale;
  logic [HOSTS-1:0] table_stale;

  // Forgets of the last five cycles, then the six with the arriving one first
  logic [LATE_FORGETS-1:0] late_valid;
  logic [LATE_FORGETS-1:0][GX_HOST_W-1:0] late_host;
  logic [LATE_FORGETS-1:0][GX_POOL_PAGE_W-1:0] late_page;
  logic [RECENT_FORGETS-1:0] recent_valid;
  logic [RECENT_FORGETS-1:0][GX_HOST_W-1:0] recent_host;
  logic [RECENT_FORGETS-1:0][GX_POOL_PAGE_W-1:0] recent_page;

  // Candidate tables
  host_entries_t entry_valid;
  logic [HOSTS-1:0][ENTRIES-1:0][GX_POOL_PAGE_W-1:0] entry_page;
  gx_hot_entry_t [HOSTS-1:0] read_entry;

  // Removal
  logic forget_held;
  logic [HOST_INDEX_W-1:0] forget_held_host;
  logic [GX_POOL_PAGE_W-1:0] forget_held_page;
  logic [ENTRIES-1:0] forget_match;

  // Reads
  logic read_held;
  logic [GX_HOST_W-1:0] read_host;
  logic [5:0] read_index;
  logic [GX_POOL_PAGE_W-1:0] read_page;
  logic read_forgotten;

  // Draw the samples
  // Each bank has its own generator so that touches of different banks in
  // one cycle are sampled independently.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_lfsr
    gx_lfsr #(
        .WIDTH(LFSR_W),
        .SEED (LFSR_W'(32'h9E37_79B9 * (bank + 1)))
    ) u_lfsr (
        .clk(clk),
        .rst_n(rst_n),
        .enable(1'b1),
        .value(lfsr_value[bank])
    );
  end

  assign sample_mask = ~(MASK_W'('1) << regs.sample_log2);

  // Sample when the masked draw bits are all zero
  // The draw takes every other bit of the register. It shifts by one bit a
  // cycle, so the next cycle draws bits that played no part in this one.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int i = 0; i < MASK_W; i++) begin
        draw[bank][i] = lfsr_value[bank][2*i];
      end
      sampled[bank] = touch_valid[bank] && (draw[bank] & sample_mask) == '0 &&
          32'(touch[bank].far_chan) < FAR && 32'(touch[bank].host) < HOSTS;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= '0;
      epoch_start <= 1'b0;
    end else begin
      taken <= sampled;
      epoch_start <= epoch_advance;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (sampled[bank]) begin
        taken_touch[bank] <= touch[bank];
      end
    end
  end

  // Pick one sample for each sketch
  for (genvar chan = 0; chan < FAR; chan++) begin : g_select
    always_comb begin
      for (int bank = 0; bank < BANKS; bank++) begin
        request[chan][bank] = taken[bank] && 32'(taken_touch[bank].far_chan) == chan;
      end
    end

    gx_rr_arb #(
        .N(BANKS)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(request[chan]),
        .advance(1'b1),
        .grant(grant[chan]),
        .grant_index(grant_index[chan]),
        .grant_valid(grant_valid[chan])
    );

    gx_hot_sketch #(
        .CFG(CFG)
    ) u_sketch (
        .clk(clk),
        .rst_n(rst_n),
        .sample_valid(grant_valid[chan]),
        .sample_host(taken_touch[grant_index[chan]].host),
        .sample_page(taken_touch[grant_index[chan]].page),
        .epoch_start(epoch_start),
        .estimate_valid(estimate_valid[chan]),
        .estimate_host(estimate_host[chan]),
        .estimate_page(estimate_page[chan]),
        .estimate(estimate[chan]),
        .estimate_epoch_start(estimate_start[chan])
    );
  end

  assign select_drops = count_ones(GX_MAX_HOSTS'(taken)) - count_ones(GX_MAX_HOSTS'(grant_valid));

  // Find the bin of each estimate
  always_comb begin
    for (int chan = 0; chan < FAR; chan++) begin
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        estimate_bin[chan][bin] = estimate[chan] == (GX_SKETCH_W'(1) << bin);
      end
    end
  end

  // Count every estimate into its host's histogram
  // Every sketch counts, including one whose sample loses the table merge.
  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        bin_add[host][bin] = '0;
        for (int chan = 0; chan < FAR; chan++) begin
          bin_add[host][bin] += (FAR_W + 1)'(estimate_valid[chan] &&
              32'(estimate_host[chan]) == host && estimate_bin[chan][bin]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current <= '0;
      hist <= '0;
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
          if (estimate_start[0]) begin
            current[host][bin] <= GX_HIST_W'(bin_add[host][bin]);
          end else if (GX_HIST_W'(bin_add[host][bin]) > BIN_MAX - current[host][bin]) begin
            current[host][bin] <= BIN_MAX;
          end else begin
            current[host][bin] <= current[host][bin] + GX_HIST_W'(bin_add[host][bin]);
          end
        end
      end
      if (estimate_start[0]) begin
        hist <= current;
      end
    end
  end

  // Keep the forgets of the last five cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid <= '0;
    end else begin
      late_valid <= {late_valid[LATE_FORGETS-2:0], forget_valid};
    end
  end

  always_ff @(posedge clk) begin
    late_host <= {late_host[LATE_FORGETS-2:0], forget_host};
    late_page <= {late_page[LATE_FORGETS-2:0], forget_page};
  end

  assign recent_valid = {late_valid, forget_valid};
  assign recent_host  = {late_host, forget_host};
  assign recent_page  = {late_page, forget_page};

  // Flag samples whose touch came no later than a forget of their page
  // Such a touch was translated before the page left the far tier, and its
  // sample would enter the page again after the forget has cleared it.
  always_comb begin
    for (int chan = 0; chan < FAR; chan++) begin
      estimate_stale[chan] = 1'b0;
      for (int recent = 0; recent < RECENT_FORGETS; recent++) begin
        estimate_stale[chan] |= recent_valid[recent] && recent_host[recent] == estimate_host[chan] &&
            recent_page[recent] == estimate_page[chan];
      end
    end
  end

  // Merge the sketches into one sample per host
  // The sketch that goes first turns every cycle. A sample that loses still
  // counted in its sketch and histogram, and is counted as dropped. A stale
  // sample takes part in the merge like any other but changes no entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn <= '0;
    end else if (32'(turn) == FAR - 1) begin
      turn <= '0;
    end else begin
      turn <= turn + FAR_W'(1);
    end
  end

  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      logic [FAR-1:0] upper;
      logic [FAR-1:0] pick;
      for (int chan = 0; chan < FAR; chan++) begin
        offer[host][chan] = estimate_valid[chan] && 32'(estimate_host[chan]) == host;
        upper[chan] = offer[host][chan] && 32'(chan) >= 32'(turn);
      end
      pick = (upper != '0) ? upper & (~upper + FAR'(1)) : offer[host] & (~offer[host] + FAR'(1));
      table_valid[host] = offer[host] != '0;
      table_stale[host] = (pick & estimate_stale) != '0;
      table_page[host] = '0;
      table_estimate[host] = '0;
      for (int chan = 0; chan < FAR; chan++) begin
        table_page[host] |= pick[chan] ? estimate_page[chan] : '0;
        table_estimate[host] |= pick[chan] ? estimate[chan] : '0;
      end
    end
  end

  always_comb begin
    merge_drops = count_ones(GX_MAX_HOSTS'(estimate_valid)) -
        count_ones(GX_MAX_HOSTS'(table_valid));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_drops <= '0;
    end else begin
      sample_drops <= select_drops + merge_drops;
    end
  end

  // Register the removal and find its entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forget_held <= 1'b0;
    end else begin
      forget_held <= forget_valid && 32'(forget_host) < HOSTS;
    end
  end

  always_ff @(posedge clk) begin
    // Keep only the index bits of this build, so that the tables are never
    // read past their end. A host out of range leaves forget_held low.
    if (forget_valid) begin
      forget_held_host <= HOST_INDEX_W'(forget_host);
      forget_held_page <= forget_page;
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      forget_match[i] = forget_held && entry_valid[forget_held_host][i] &&
          entry_page[forget_held_host][i] == forget_held_page;
    end
  end

  // Candidate tables
  for (genvar host = 0; host < HOSTS; host++) begin : g_table
    gx_hot_table #(
        .CFG(CFG)
    ) u_table (
        .clk(clk),
        .rst_n(rst_n),
        .sample_valid(table_valid[host] && !table_stale[host]),
        .sample_page(table_page[host]),
        .sample_estimate(table_estimate[host]),
        .epoch_start(estimate_start[0]),
        .forget_valid(forget_held && 32'(forget_held_host) == host),
        .forget_page(forget_held_page),
        .forget_match(forget_match),
        .entry_valid(entry_valid[host]),
        .entry_page(entry_page[host]),
        .read_index(read_index[INDEX_W-1:0]),
        .read_entry(read_entry[host])
    );
  end

  // Register the read, then the entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_held <= 1'b0;
      cand_data_valid <= 1'b0;
    end else begin
      read_held <= cand_read_valid;
      cand_data_valid <= read_held;
    end
  end

  // Hide an entry whose page was forgotten in this cycle or the five before
  // The table clears the entry at the end of the cycle after the forget, and
  // the policy engine stops comparing the page with its flight table once the
  // forget has left. A read that takes the entry in the cycle of the forget or
  // the next one would otherwise offer a page that is near by now.
  assign read_page = read_entry[HOST_INDEX_W'(read_host)].page;

  always_comb begin
    read_forgotten = 1'b0;
    for (int recent = 0; recent < RECENT_FORGETS; recent++) begin
      read_forgotten |= recent_valid[recent] && recent_host[recent] == read_host &&
          recent_page[recent] == read_page;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_read_valid) begin
      read_host  <= cand_read_host;
      read_index <= cand_read_index;
    end
    if (read_held) begin
      cand_data_host  <= read_host;
      cand_data_index <= read_index;
      if (32'(read_host) < HOSTS && 32'(read_index) < ENTRIES && !read_forgotten) begin
        cand_data <= read_entry[HOST_INDEX_W'(read_host)];
      end else begin
        cand_data <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  int unsigned advance_gap;
  logic touch_outside;
  logic [FAR-1:0] grant_index_hit;

  always_comb begin
    for (int chan = 0; chan < FAR; chan++) begin
      grant_index_hit[chan] = grant[chan][grant_index[chan]];
    end
  end

  always_comb begin
    touch_outside = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (touch_valid[bank] && (32'(touch[bank].far_chan) >= FAR || 32'(touch[bank].host) >= HOSTS)) begin
        touch_outside = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_gap <= 32'hFFFF_FFFF;
    end else if (epoch_advance) begin
      advance_gap <= 0;
    end else if (advance_gap != 32'hFFFF_FFFF) begin
      advance_gap <= advance_gap + 1;
    end
  end

  a_epoch_period :
  assert property (@(posedge clk) disable iff (!rst_n)
    epoch_advance |-> advance_gap == 32'hFFFF_FFFF || advance_gap >= 4095);

  a_touch_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) !touch_outside);

  a_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_read_valid |-> 32'(cand_read_host) < HOSTS && 32'(cand_read_index) < ENTRIES);

  // No answer holds a page forgotten in the cycle before it
  a_answer_not_forgotten :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_data_valid && cand_data.valid |-> !($past(
      forget_valid
  ) && $past(
      forget_host
  ) == cand_data_host && $past(
      forget_page
  ) == cand_data.page));

  a_forget_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) forget_valid |-> 32'(forget_host) < HOSTS);

  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grant_valid & ~(grant_valid & grant_index_hit)) == '0);

  a_select_drops :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(select_drops) <= BANKS - 1);

  a_merge_drops :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(merge_drops) <= FAR - 1);

  a_markers_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) estimate_start == '0 || estimate_start == '1);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {touch_valid, epoch_advance, cand_read_valid, forget_valid}
  ));
`endif

endmodule

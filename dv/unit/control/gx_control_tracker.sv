// Hot-page tracker stand-in

module gx_control_tracker
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic epoch_advance,

    // Candidate reads
    input  logic                          cand_read_valid,
    input  logic          [GX_HOST_W-1:0] cand_read_host,
    input  logic          [          5:0] cand_read_index,
    output logic                          cand_data_valid,
    output logic          [GX_HOST_W-1:0] cand_data_host,
    output logic          [          5:0] cand_data_index,
    output gx_hot_entry_t                 cand_data,

    // Entry removal
    input logic forget_valid,
    input logic [GX_HOST_W-1:0] forget_host,
    input logic [GX_POOL_PAGE_W-1:0] forget_page,

    // Histograms and drops
    output logic [CFG.hosts-1:0][GX_HIST_BINS-1:0][GX_HIST_W-1:0] hist,
    output logic [2:0] sample_drops
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned CANDIDATES = 64;

  // A read answers free for a page forgotten in the cycle it takes its
  // entry or in the five cycles before, as the tracker does
  localparam longint unsigned HIDDEN_CYCLES = 6;

  // Written by the testbench
  gx_hot_entry_t entries[HOSTS][CANDIDATES];
  logic [GX_HIST_W-1:0] counting[HOSTS][GX_HIST_BINS];
  logic [2:0] drops;
  int unsigned hist_delay;

  // Cycles between a forget and the removal of its page. With 0 a read made
  // in the cycle of the forget still takes the page from its entry. The
  // answers hide it, whatever the lag up to four.
  int unsigned forget_lag;

  // Pages put since their last removal
  bit offered[logic [GX_POOL_PAGE_W-1:0]];

  typedef struct {
    int unsigned host;
    logic [GX_POOL_PAGE_W-1:0] page;
    longint unsigned due;
  } removal_t;

  removal_t removals[$];
  removal_t forgotten[$];
  longint unsigned ticks;

  logic read_valid;
  logic [GX_HOST_W-1:0] read_host;
  logic [5:0] read_index;
  gx_hot_entry_t read_entry;

  initial begin
    drops = '0;
    hist_delay = 6;
    forget_lag = 0;
    for (int host = 0; host < HOSTS; host++) begin
      for (int index = 0; index < CANDIDATES; index++) begin
        entries[host][index] = '0;
      end
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        counting[host][bin] = '0;
      end
    end
  end

  assign sample_drops = drops;

  // Clear every entry
  task automatic clear();
    for (int host = 0; host < HOSTS; host++) begin
      for (int index = 0; index < CANDIDATES; index++) begin
        entries[host][index] = '0;
      end
    end
    offered.delete();
  endtask

  // Place a candidate
  task automatic put(input int unsigned host, input int unsigned index,
                     input logic [GX_POOL_PAGE_W-1:0] page, input int unsigned count);
    entries[host][index].valid = 1'b1;
    entries[host][index].page = page;
    entries[host][index].count = GX_SKETCH_W'(count);
    offered[page] = 1'b1;
  endtask

  // Find the candidate holding a page
  function automatic int find(int unsigned host, logic [GX_POOL_PAGE_W-1:0] page);
    for (int index = 0; index < CANDIDATES; index++) begin
      if (entries[host][index].valid && entries[host][index].page == page) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Remove every entry of a host that holds a page
  task automatic remove(input int unsigned host, input logic [GX_POOL_PAGE_W-1:0] page);
    for (int index = 0; index < CANDIDATES; index++) begin
      if (entries[host][index].valid && entries[host][index].page == page) begin
        entries[host][index].valid = 1'b0;
      end
    end
    offered.delete(page);
  endtask

  // Tell whether a page was forgotten in this cycle or the ones before
  function automatic bit hidden(input int unsigned host, input logic [GX_POOL_PAGE_W-1:0] page);
    foreach (forgotten[index]) begin
      if (forgotten[index].host == host && forgotten[index].page == page) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Return reads two cycles later, with the entry as it was when read
  // A read takes the entry before the removals due at the same edge. Its
  // answer is free if the page was forgotten in the cycle before the answer
  // or in the five cycles before that.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      cand_data_valid <= 1'b0;
      cand_data <= '0;
      cand_data_host <= '0;
      cand_data_index <= '0;
      removals.delete();
      forgotten.delete();
      ticks = 0;
    end else begin
      read_valid <= cand_read_valid;
      read_host  <= cand_read_host;
      read_index <= cand_read_index;
      if (cand_read_valid) begin
        read_entry <= entries[cand_read_host][cand_read_index];
      end

      // Keep the forgets of the last six cycles
      while (forgotten.size() > 0 && forgotten[0].due + HIDDEN_CYCLES <= ticks) begin
        void'(forgotten.pop_front());
      end
      if (forget_valid) begin
        removals.push_back('{32'(forget_host), forget_page, ticks + longint'(forget_lag)});
        forgotten.push_back('{32'(forget_host), forget_page, ticks});
      end

      cand_data_valid <= read_valid;
      cand_data_host <= read_host;
      cand_data_index <= read_index;
      cand_data <= (read_valid && !hidden(32'(read_host), read_entry.page)) ? read_entry : '0;

      while (removals.size() > 0 && removals[0].due <= ticks) begin
        removal_t removal;
        removal = removals.pop_front();
        remove(removal.host, removal.page);
      end
      ticks++;
    end
  end

  // Show the counted histograms some cycles after the advance, as the
  // tracker does once its sketch pipelines have turned over
  int unsigned switch_countdown;
  logic [GX_HIST_W-1:0] finished[HOSTS][GX_HIST_BINS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist <= '0;
      switch_countdown <= 0;
    end else if (epoch_advance) begin
      finished <= counting;
      switch_countdown <= hist_delay;
      if (hist_delay == 0) begin
        for (int host = 0; host < HOSTS; host++) begin
          for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
            hist[host][bin] <= counting[host][bin];
          end
        end
      end
    end else if (switch_countdown > 0) begin
      switch_countdown <= switch_countdown - 1;
      if (switch_countdown == 1) begin
        for (int host = 0; host < HOSTS; host++) begin
          for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
            hist[host][bin] <= finished[host][bin];
          end
        end
      end
    end
  end

endmodule

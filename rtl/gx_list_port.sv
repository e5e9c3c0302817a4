// Free-list line port

module gx_list_port
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned LISTS = 3,
    parameter int unsigned LIST_W = 2,
    parameter int unsigned LINE_W = 27,
    parameter int unsigned TAG_W = 2,
    parameter int unsigned WRITES = 4,
    parameter int unsigned READS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init,
    input logic [LISTS-1:0][GX_CPAGE_W-1:0] region_base,

    // Line writes from the lists
    input  logic [LISTS-1:0]                spill_valid,
    output logic [LISTS-1:0]                spill_ready,
    input  logic [LISTS-1:0][   LINE_W-1:0] spill_line,
    input  logic [LISTS-1:0][GX_DATA_W-1:0] spill_data,

    // Line reads from the lists
    input  logic [LISTS-1:0]             fill_valid,
    output logic [LISTS-1:0]             fill_ready,
    input  logic [LISTS-1:0][LINE_W-1:0] fill_line,
    input  logic [LISTS-1:0][ TAG_W-1:0] fill_tag,

    // Read data back to the lists, one lane per near channel and one for the buffer
    output logic [CFG.near_chans:0]                lane_valid,
    output logic [CFG.near_chans:0][   LIST_W-1:0] lane_list,
    output logic [CFG.near_chans:0][    TAG_W-1:0] lane_tag,
    output logic [CFG.near_chans:0]                lane_error,
    output logic [CFG.near_chans:0][GX_DATA_W-1:0] lane_data,

    // Near channel class ports
    output logic     [CFG.near_chans-1:0] creq_valid,
    input  logic     [CFG.near_chans-1:0] creq_ready,
    output gx_creq_t [CFG.near_chans-1:0] creq,
    input  logic     [CFG.near_chans-1:0] cres_valid,
    input  gx_cres_t [CFG.near_chans-1:0] cres,

    // First failing response of the cycle
    output logic                  error_valid,
    output logic                  error_write,
    output logic [    LIST_W-1:0] error_list,
    output logic [GX_CADDR_W-1:0] error_caddr,
    output logic [CFG.near_chans-1:0] error_dropped
);

  localparam int unsigned NN = CFG.near_chans;
  localparam int unsigned BUFFER_LANE = NN;
  localparam int unsigned NEAR_W = (NN > 1) ? $clog2(NN) : 1;
  localparam int unsigned NEAR_SHIFT = (NN > 1) ? $clog2(NN) : 0;
  localparam int unsigned WRITE_W = (WRITES > 1) ? $clog2(WRITES) : 1;
  localparam int unsigned READ_W = (READS > 1) ? $clog2(READS) : 1;
  localparam int unsigned ENTRIES = WRITES + READS;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned INDEX_W = (WRITE_W > READ_W) ? WRITE_W : READ_W;
  localparam int unsigned SOURCE_W = GX_SOURCE_W - 2;

  if (LISTS < 2 || LIST_W != $clog2(LISTS)) begin : g_list_check
    $error("gx_list_port: LIST_W must be the index width of LISTS");
  end

  // Write buffer
  logic [WRITES-1:0] write_busy;
  logic [WRITES-1:0] write_sent;
  logic [WRITES-1:0] write_newest;
  logic [WRITES-1:0][WRITES-1:0] write_older;
  logic [WRITES-1:0][LIST_W-1:0] write_list;
  logic [WRITES-1:0][LINE_W-1:0] write_line;
  logic [WRITES-1:0][NEAR_W-1:0] write_chan;
  logic [WRITES-1:0][GX_CADDR_W-1:0] write_caddr;
  logic [GX_DATA_W-1:0] write_data[WRITES];

  // Read trackers
  logic [READS-1:0] read_busy;
  logic [READS-1:0] read_sent;
  logic [READS-1:0] read_stale;
  logic [READS-1:0][LIST_W-1:0] read_list;
  logic [READS-1:0][TAG_W-1:0] read_tag;
  logic [READS-1:0][LINE_W-1:0] read_line;
  logic [READS-1:0][NEAR_W-1:0] read_chan;
  logic [READS-1:0][GX_CADDR_W-1:0] read_caddr;

  // Acceptance
  logic [LISTS-1:0] spill_grant;
  logic [LIST_W-1:0] spill_index;
  logic spill_any;
  logic spill_fire;
  logic [LIST_W-1:0] spill_list;
  logic [LINE_W-1:0] spill_sel_line;
  logic [GX_DATA_W-1:0] spill_sel_data;
  logic [GX_CPAGE_W-1:0] spill_sel_base;
  logic [WRITES-1:0] spill_same;
  logic write_has_free;
  logic [WRITE_W-1:0] write_free_index;

  logic [LISTS-1:0] fill_grant;
  logic [LIST_W-1:0] fill_index;
  logic fill_any;
  logic fill_fire;
  logic [LIST_W-1:0] fill_list;
  logic [LINE_W-1:0] fill_sel_line;
  logic [TAG_W-1:0] fill_sel_tag;
  logic [GX_CPAGE_W-1:0] fill_sel_base;
  logic [WRITES-1:0] buffer_hit;
  logic buffer_hit_any;
  logic [WRITE_W-1:0] buffer_hit_index;
  logic buffer_serve;
  logic read_alloc;
  logic read_has_free;
  logic [READ_W-1:0] read_free_index;

  // Buffer lane
  logic buffer_lane_valid;
  logic [LIST_W-1:0] buffer_lane_list;
  logic [TAG_W-1:0] buffer_lane_tag;
  logic [GX_DATA_W-1:0] buffer_lane_data;

  // Issue
  logic [WRITES-1:0][READS-1:0] write_read_conflict;
  logic [NN-1:0][ENTRIES-1:0] issue_request;
  logic [NN-1:0][ENTRIES-1:0] issue_grant;
  logic [NN-1:0][ENTRY_W-1:0] issue_index;
  logic [NN-1:0] issue_any;
  logic [NN-1:0] issue_load;
  logic [WRITES-1:0] write_issue;
  logic [READS-1:0] read_issue;
  logic [NN-1:0] out_write;
  logic [NN-1:0][INDEX_W-1:0] out_index;
  logic [NN-1:0][GX_CADDR_W-1:0] out_caddr;

  // Responses
  logic [NN-1:0] write_response;
  logic [NN-1:0] read_response;
  logic [NN-1:0] response_error;
  logic [NN-1:0][INDEX_W-1:0] response_index;
  logic [WRITES-1:0] write_done;
  logic [READS-1:0] read_done;

  function automatic logic [GX_CADDR_W-1:0] region_caddr(input logic [GX_CPAGE_W-1:0] base,
                                                         input logic [LINE_W-1:0] line);
    return {base, {GX_PAGE_OFFSET_W - GX_LINE_OFFSET_W{1'b0}}} + GX_CADDR_W'(line >> NEAR_SHIFT);
  endfunction

  function automatic logic [NEAR_W-1:0] region_chan(input logic [NEAR_W-1:0] line_low);
    return (NN > 1) ? line_low : '0;
  endfunction

  // Pick free entries
  always_comb begin
    write_has_free   = 1'b0;
    write_free_index = '0;
    for (int i = WRITES - 1; i >= 0; i--) begin
      if (!write_busy[i]) begin
        write_has_free   = 1'b1;
        write_free_index = WRITE_W'(i);
      end
    end
    read_has_free   = 1'b0;
    read_free_index = '0;
    for (int i = READS - 1; i >= 0; i--) begin
      if (!read_busy[i]) begin
        read_has_free   = 1'b1;
        read_free_index = READ_W'(i);
      end
    end
  end

  // Accept one line write per cycle
  gx_rr_arb #(
      .N(LISTS)
  ) u_spill_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(spill_valid),
      .advance(spill_fire),
      .grant(spill_grant),
      .grant_index(spill_index),
      .grant_valid(spill_any)
  );

  assign spill_fire  = spill_any && write_has_free;
  assign spill_ready = spill_grant & {LISTS{write_has_free}};
  assign spill_list  = spill_index;

  always_comb begin
    spill_sel_line = '0;
    spill_sel_data = '0;
    spill_sel_base = '0;
    for (int l = 0; l < LISTS; l++) begin
      if (spill_grant[l]) begin
        spill_sel_line = spill_line[l];
        spill_sel_data = spill_data[l];
        spill_sel_base = region_base[l];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < WRITES; i++) begin
      spill_same[i] = write_busy[i] && write_list[i] == spill_list && write_line[i] == spill_sel_line;
    end
  end

  // Accept one line read per cycle
  gx_rr_arb #(
      .N(LISTS)
  ) u_fill_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(fill_valid),
      .advance(fill_fire),
      .grant(fill_grant),
      .grant_index(fill_index),
      .grant_valid(fill_any)
  );

  assign fill_list = fill_index;

  always_comb begin
    fill_sel_line = '0;
    fill_sel_tag  = '0;
    fill_sel_base = '0;
    for (int l = 0; l < LISTS; l++) begin
      if (fill_grant[l]) begin
        fill_sel_line = fill_line[l];
        fill_sel_tag  = fill_tag[l];
        fill_sel_base = region_base[l];
      end
    end
  end

  // Match the read against buffered writes
  // A line whose write has not had its response may still be old in memory,
  // because AXI orders nothing across IDs, so the newest buffered copy is used.
  always_comb begin
    buffer_hit_index = '0;
    for (int i = 0; i < WRITES; i++) begin
      buffer_hit[i] = write_busy[i] && write_newest[i] && write_list[i] == fill_list &&
          write_line[i] == fill_sel_line;
      if (buffer_hit[i]) begin
        buffer_hit_index = WRITE_W'(i);
      end
    end
  end

  assign buffer_hit_any = |buffer_hit;
  assign fill_fire = fill_any && (buffer_hit_any || read_has_free);
  assign fill_ready = fill_grant & {LISTS{buffer_hit_any || read_has_free}};
  assign buffer_serve = fill_fire && buffer_hit_any;
  assign read_alloc = fill_fire && !buffer_hit_any;

  // Register the buffered copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_lane_valid <= 1'b0;
      buffer_lane_list  <= '0;
      buffer_lane_tag   <= '0;
    end else begin
      buffer_lane_valid <= buffer_serve && !init;
      buffer_lane_list  <= fill_list;
      buffer_lane_tag   <= fill_sel_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_serve) begin
      buffer_lane_data <= write_data[buffer_hit_index];
    end
  end

  // Find writes held back by reads of the same line
  always_comb begin
    for (int w = 0; w < WRITES; w++) begin
      for (int r = 0; r < READS; r++) begin
        write_read_conflict[w][r] = read_busy[r] && read_list[r] == write_list[w] &&
            read_line[r] == write_line[w];
      end
    end
  end

  // Issue one request per channel
  for (genvar n = 0; n < NN; n++) begin : g_issue
    always_comb begin
      for (int w = 0; w < WRITES; w++) begin
        issue_request[n][w] = write_busy[w] && !write_sent[w] && write_chan[w] == NEAR_W'(n) &&
            (write_older[w] & write_busy) == '0 && write_read_conflict[w] == '0;
      end
      for (int r = 0; r < READS; r++) begin
        issue_request[n][WRITES+r] = read_busy[r] && !read_sent[r] && read_chan[r] == NEAR_W'(n);
      end
    end

    gx_rr_arb #(
        .N(ENTRIES)
    ) u_issue_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(issue_request[n]),
        .advance(issue_load[n]),
        .grant(issue_grant[n]),
        .grant_index(issue_index[n]),
        .grant_valid(issue_any[n])
    );

    assign issue_load[n] = issue_any[n] && (!creq_valid[n] || creq_ready[n]);

    // Hold the request until the channel takes it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        creq_valid[n] <= 1'b0;
        out_write[n]  <= 1'b0;
        out_index[n]  <= '0;
        out_caddr[n]  <= '0;
      end else if (issue_load[n]) begin
        creq_valid[n] <= 1'b1;
        if (32'(issue_index[n]) < WRITES) begin
          out_write[n] <= 1'b1;
          out_index[n] <= INDEX_W'(issue_index[n]);
          out_caddr[n] <= write_caddr[WRITE_W'(issue_index[n])];
        end else begin
          out_write[n] <= 1'b0;
          out_index[n] <= INDEX_W'(32'(issue_index[n]) - WRITES);
          out_caddr[n] <= read_caddr[READ_W'(32'(issue_index[n])-WRITES)];
        end
      end else if (creq_ready[n]) begin
        creq_valid[n] <= 1'b0;
      end
    end

    // Build the class request
    always_comb begin
      creq[n] = '0;
      creq[n].kind = out_write[n] ? GX_CLS_LIST_WRITE : GX_CLS_LIST_READ;
      creq[n].caddr = out_caddr[n];
      creq[n].unit = GX_SRC_EPOCH;
      creq[n].source = SOURCE_W'(out_index[n]);
      creq[n].data = out_write[n] ? write_data[out_index[n][WRITE_W-1:0]] : '0;
    end
  end

  always_comb begin
    write_issue = '0;
    read_issue  = '0;
    for (int n = 0; n < NN; n++) begin
      write_issue |= issue_load[n] ? issue_grant[n][WRITES-1:0] : '0;
      read_issue |= issue_load[n] ? issue_grant[n][ENTRIES-1:WRITES] : '0;
    end
  end

  // Decode responses
  always_comb begin
    write_done = '0;
    read_done  = '0;
    for (int n = 0; n < NN; n++) begin
      write_response[n] = cres_valid[n] && cres[n].unit == GX_SRC_EPOCH &&
          cres[n].kind == GX_CLS_LIST_WRITE;
      read_response[n] = cres_valid[n] && cres[n].unit == GX_SRC_EPOCH &&
          cres[n].kind == GX_CLS_LIST_READ;
      response_error[n] = (write_response[n] || read_response[n]) && cres[n].status != GX_CRES_OKAY;
      response_index[n] = INDEX_W'(cres[n].source);
      for (int w = 0; w < WRITES; w++) begin
        write_done[w] |= write_response[n] && response_index[n] == INDEX_W'(w);
      end
      for (int r = 0; r < READS; r++) begin
        read_done[r] |= read_response[n] && response_index[n] == INDEX_W'(r);
      end
    end
  end

  // Route read data to the lists
  // Lanes are dropped in the cycle of an init and for reads issued before it.
  always_comb begin
    for (int n = 0; n < NN; n++) begin
      lane_valid[n] = read_response[n] && !read_stale[response_index[n][READ_W-1:0]] && !init;
      lane_list[n]  = read_list[response_index[n][READ_W-1:0]];
      lane_tag[n]   = read_tag[response_index[n][READ_W-1:0]];
      lane_error[n] = response_error[n];
      lane_data[n]  = cres[n].data;
    end
    lane_valid[BUFFER_LANE] = buffer_lane_valid && !init;
    lane_list[BUFFER_LANE]  = buffer_lane_list;
    lane_tag[BUFFER_LANE]   = buffer_lane_tag;
    lane_error[BUFFER_LANE] = 1'b0;
    lane_data[BUFFER_LANE]  = buffer_lane_data;
  end

  // Update the write buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_busy   <= '0;
      write_sent   <= '0;
      write_newest <= '0;
      write_older  <= '0;
      write_list   <= '0;
      write_line   <= '0;
      write_chan   <= '0;
      write_caddr  <= '0;
    end else begin
      for (int w = 0; w < WRITES; w++) begin
        if (write_done[w]) begin
          write_busy[w] <= 1'b0;
        end
        if (write_issue[w]) begin
          write_sent[w] <= 1'b1;
        end
        if (spill_fire) begin
          write_older[w][write_free_index] <= 1'b0;
          if (spill_same[w]) begin
            write_newest[w] <= 1'b0;
          end
        end
        if (spill_fire && write_free_index == WRITE_W'(w)) begin
          write_busy[w]   <= 1'b1;
          write_sent[w]   <= 1'b0;
          write_newest[w] <= 1'b1;
          write_older[w]  <= spill_same;
          write_list[w]   <= spill_list;
          write_line[w]   <= spill_sel_line;
          write_chan[w]   <= region_chan(spill_sel_line[NEAR_W-1:0]);
          write_caddr[w]  <= region_caddr(spill_sel_base, spill_sel_line);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WRITES; w++) begin
      if (spill_fire && write_free_index == WRITE_W'(w)) begin
        write_data[w] <= spill_sel_data;
      end
    end
  end

  // Update the read trackers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy  <= '0;
      read_sent  <= '0;
      read_stale <= '0;
      read_list  <= '0;
      read_tag   <= '0;
      read_line  <= '0;
      read_chan  <= '0;
      read_caddr <= '0;
    end else begin
      for (int r = 0; r < READS; r++) begin
        if (read_done[r]) begin
          read_busy[r] <= 1'b0;
        end
        if (read_issue[r]) begin
          read_sent[r] <= 1'b1;
        end
        if (init) begin
          read_stale[r] <= 1'b1;
        end
        if (read_alloc && read_free_index == READ_W'(r)) begin
          read_busy[r]  <= 1'b1;
          read_sent[r]  <= 1'b0;
          read_stale[r] <= init;
          read_list[r]  <= fill_list;
          read_tag[r]   <= fill_sel_tag;
          read_line[r]  <= fill_sel_line;
          read_chan[r]  <= region_chan(fill_sel_line[NEAR_W-1:0]);
          read_caddr[r] <= region_caddr(fill_sel_base, fill_sel_line);
        end
      end
    end
  end

  // Flag every failing response behind the first, which goes unreported
  assign error_dropped = response_error & (response_error - NN'(1));

  // Report the first failing response of the cycle
  always_comb begin
    error_valid = 1'b0;
    error_write = 1'b0;
    error_list  = '0;
    error_caddr = '0;
    for (int n = NN - 1; n >= 0; n--) begin
      if (response_error[n]) begin
        error_valid = 1'b1;
        error_write = write_response[n];
        if (write_response[n]) begin
          error_list  = write_list[response_index[n][WRITE_W-1:0]];
          error_caddr = write_caddr[response_index[n][WRITE_W-1:0]];
        end else begin
          error_list  = read_list[response_index[n][READ_W-1:0]];
          error_caddr = read_caddr[response_index[n][READ_W-1:0]];
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar n = 0; n < NN; n++) begin : g_channel_checks
    a_creq_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      creq_valid[n] && !creq_ready[n] |=> creq_valid[n] && $stable(
        creq[n]
    ));

    a_write_response_known :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_response[n] |-> 32'(response_index[n]) < WRITES &&
          write_busy[response_index[n][WRITE_W-1:0]] && write_sent[response_index[n][WRITE_W-1:0]]);

    a_read_response_known :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_response[n] |-> 32'(response_index[n]) < READS &&
          read_busy[response_index[n][READ_W-1:0]] && read_sent[response_index[n][READ_W-1:0]]);

    a_creq_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {creq_valid[n], creq_ready[n]}
    ));
  end

  a_one_newest_copy :
  assert property (@(posedge clk) disable iff (!rst_n) fill_any |-> $onehot0(buffer_hit));

  a_no_read_of_new_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    spill_fire && fill_any |-> !(spill_list == fill_list && spill_sel_line == fill_sel_line));

  logic [WRITES-1:0] write_twin_sent;
  always_comb begin
    for (int i = 0; i < WRITES; i++) begin
      write_twin_sent[i] = 1'b0;
      for (int j = 0; j < WRITES; j++) begin
        if (i != j && write_busy[i] && write_sent[i] && write_busy[j] && write_sent[j] &&
            write_list[i] == write_list[j] && write_line[i] == write_line[j]) begin
          write_twin_sent[i] = 1'b1;
        end
      end
    end
  end

  a_one_write_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) write_twin_sent == '0);

  a_issue_busy_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_issue & ~write_busy) == '0 && (read_issue & ~read_busy) == '0);

  a_lanes_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(lane_valid));
`endif

endmodule

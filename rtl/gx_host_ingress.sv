// Host port ingress

module gx_host_ingress
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter type host_req_t = gx_host_req_t,
    parameter int unsigned HOST = 0
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Every unit takes the register struct, but the ingress reads none of it.
    input gx_regs_t regs,
    // verilator lint_on UNUSEDSIGNAL

    // Host side
    input  host_req_t req,
    input  logic      req_valid,
    output logic      req_credit,
    input  logic      flush_req,
    output logic      flush_done,

    // To the decoder
    output logic     ireq_valid,
    input  logic     ireq_ready,
    output gx_ireq_t ireq,

    // Write-data read port, one requester per channel
    input  logic      [CFG.near_chans+CFG.far_chans-1:0]               wdb_read_valid,
    input  logic      [CFG.near_chans+CFG.far_chans-1:0][GX_WDB_W-1:0] wdb_read_index,
    output logic      [CFG.near_chans+CFG.far_chans-1:0]               wdb_read_grant,
    output gx_wdata_t                                                  wdb_read_data,

    // Tag release from the egress
    input logic                tag_release_valid,
    input logic [GX_TAG_W-1:0] tag_release_tag,

    // Faults
    output logic      fault_valid,
    output gx_fault_t fault
);

  localparam int unsigned NC = CFG.near_chans + CFG.far_chans;
  localparam int unsigned DEPTH = CFG.ingress_depth;
  localparam int unsigned CREDIT_W = $clog2(DEPTH + 1);
  localparam int unsigned WDB_LIMIT = CFG.wdb_entries;
  // A limit that covers every tag gives each tag a row of its own. Below that,
  // writes waiting in the request queue keep their data in the buffer too, so
  // it has a row for every queue entry on top of the write limit.
  localparam bit ROW_PER_TAG = WDB_LIMIT >= GX_TAGS;
  localparam int unsigned WDB_ROWS = ROW_PER_TAG ? GX_TAGS : WDB_LIMIT + DEPTH;
  localparam int unsigned ROW_W = $clog2(WDB_ROWS);
  localparam int unsigned TAG_COUNT_W = $clog2(GX_TAGS + 1);

  typedef logic [ROW_W-1:0] row_t;

  if (WDB_ROWS > (1 << GX_WDB_W)) begin : g_rows_check
    $error("gx_host_ingress: write-data rows do not fit the index field");
  end
  if (DEPTH < 1 || WDB_LIMIT < 1) begin : g_depth_check
    $error("gx_host_ingress: queue depth and write limit must be at least 1");
  end

  logic running;

  logic in_valid;
  gx_op_e in_op;
  logic [GX_TAG_W-1:0] in_tag;
  logic [GX_HLINE_W-1:0] in_line;
  gx_wdata_t in_wdata;
  logic in_flush;
  logic prev_flush;

  logic [CREDIT_W-1:0] host_credits;
  logic [CREDIT_W-1:0] owed_credits;
  logic flush_end;
  logic has_credit;
  logic tag_busy;
  logic drop_flushing;
  logic drop_no_credit;
  logic drop_tag_busy;
  logic accept;
  logic spend;
  logic launch;

  logic [GX_TAGS-1:0] busy;
  logic [TAG_COUNT_W-1:0] tag_count;
  logic [TAG_COUNT_W-1:0] tag_count_next;

  gx_ireq_t new_ireq;
  gx_ireq_t queue_head;
  logic queue_push;
  logic queue_push_ready;
  logic queue_valid;
  logic queue_pop;
  logic [$clog2(DEPTH+1)-1:0] queue_count;
  logic head_present;
  logic head_may_leave;
  logic handshake;

  logic alloc;
  row_t alloc_row;

  logic [NC-1:0] read_request;
  logic [NC-1:0] read_grant;
  logic [(NC > 1 ? $clog2(NC) : 1)-1:0] read_index;
  logic read_grant_valid;

  // Leave reset one cycle late
  // Nothing is sampled in the first cycle after reset, so a request presented
  // then is ignored without a fault.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Register the host request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_op <= GX_OP_READ;
      in_tag <= '0;
      in_line <= '0;
      in_flush <= 1'b0;
      prev_flush <= 1'b0;
    end else begin
      in_valid <= req_valid && running;
      if (req_valid && running) begin
        in_op   <= req.op;
        in_tag  <= req.tag;
        in_line <= req.line_addr;
      end
      in_flush   <= flush_req && running;
      prev_flush <= in_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && running && req.op == GX_OP_WRITE) begin
      in_wdata.strb <= req.strb;
      in_wdata.data <= req.data;
    end
  end

  // Check credit, tag and flush
  // A credit counts from the cycle its pulse is seen. When flush_req falls
  // the host starts again from zero, so credits it still held are folded
  // back into the owed count.
  assign flush_end = !in_flush && prev_flush;
  assign has_credit = (host_credits != '0) && !flush_end;
  assign tag_busy = busy[in_tag];

  assign drop_flushing = in_valid && in_flush;
  assign drop_no_credit = in_valid && !in_flush && !has_credit;
  assign drop_tag_busy = in_valid && !in_flush && has_credit && tag_busy;
  assign accept = in_valid && !in_flush && has_credit && !tag_busy;
  assign spend = drop_tag_busy || accept;

  // Return credits one per cycle
  // The first pulse is seen in the second cycle after reset, because nothing
  // is accepted in the first.
  assign launch = (owed_credits != '0) && !flush_req && !in_flush && !prev_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_credits <= '0;
      owed_credits <= CREDIT_W'(DEPTH);
      req_credit   <= 1'b0;
    end else begin
      if (flush_end) begin
        host_credits <= '0;
      end else begin
        host_credits <= host_credits + CREDIT_W'(req_credit) - CREDIT_W'(spend);
      end
      owed_credits <= owed_credits + CREDIT_W'(drop_tag_busy) + CREDIT_W'(handshake)
          + (flush_end ? host_credits : '0) - CREDIT_W'(launch);
      req_credit <= launch;
    end
  end

  // Track outstanding tags
  always_comb begin
    tag_count_next = tag_count;
    if (accept && !tag_release_valid) begin
      tag_count_next = tag_count + TAG_COUNT_W'(1);
    end else if (!accept && tag_release_valid) begin
      tag_count_next = tag_count - TAG_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
      tag_count <= '0;
    end else begin
      if (accept) begin
        busy[in_tag] <= 1'b1;
      end
      if (tag_release_valid) begin
        busy[tag_release_tag] <= 1'b0;
      end
      tag_count <= tag_count_next;
    end
  end

  // Report flush completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done <= 1'b0;
    end else begin
      flush_done <= flush_req && in_flush && (tag_count_next == '0);
    end
  end

  // Allocate a write-data row
  assign alloc = accept && (in_op == GX_OP_WRITE);

  if (ROW_PER_TAG) begin : g_row_per_tag
    // Take the row of the tag
    // A tag is accepted again only after its response, and every channel read
    // of its row comes before that, so a row is never freed explicitly.
    assign alloc_row = row_t'(in_tag);
    assign head_may_leave = 1'b1;
  end else begin : g_row_pool
    localparam int unsigned WDB_OUT_W = $clog2(WDB_LIMIT + 1);

    typedef struct packed {
      logic is_write;
      row_t row;
    } tag_record_t;

    logic [WDB_OUT_W-1:0] writes_out;
    logic [ROW_W:0] row_bump;
    row_t recycle_head;
    logic recycle_valid;
    logic recycle_pop;
    logic recycle_push;
    logic recycle_push_ready;
    logic [$clog2(WDB_ROWS+1)-1:0] recycle_count;
    logic release_pending;
    tag_record_t release_record;

    assign alloc_row   = recycle_valid ? recycle_head : row_t'(row_bump);
    assign recycle_pop = alloc && recycle_valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_bump <= '0;
      end else if (alloc && !recycle_valid) begin
        row_bump <= row_bump + (ROW_W + 1)'(1);
      end
    end

    gx_fifo #(
        .T(row_t),
        .DEPTH(WDB_ROWS)
    ) u_recycle (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(recycle_push),
        .push_ready(recycle_push_ready),
        .push_data(release_record.row),
        .pop_valid(recycle_valid),
        .pop_ready(recycle_pop),
        .pop_data(recycle_head),
        .count(recycle_count)
    );

    // Remember each tag's row
    gx_ram_1r1w #(
        .WIDTH($bits(tag_record_t)),
        .DEPTH(GX_TAGS)
    ) u_tag_record (
        .clk(clk),
        .read_enable(tag_release_valid),
        .read_address(tag_release_tag),
        .read_data(release_record),
        .write_enable(accept),
        .write_address(in_tag),
        .write_data({alloc, alloc_row})
    );

    // Free the row of a released write
    // The write count drops only when the row is back on the free list, so a
    // write let out of the queue always finds a row for the next accept.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        release_pending <= 1'b0;
      end else begin
        release_pending <= tag_release_valid;
      end
    end

    assign recycle_push = release_pending && release_record.is_write;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writes_out <= '0;
      end else begin
        writes_out <= writes_out + WDB_OUT_W'(handshake && ireq.op == GX_OP_WRITE)
            - WDB_OUT_W'(recycle_push);
      end
    end

    // Let a write leave only while fewer than the limit are past the queue
    assign head_may_leave = (ireq.op == GX_OP_READ) || (writes_out < WDB_OUT_W'(WDB_LIMIT));
  end

  // Store write data
  // Two ports, because a host write is stored in the cycle that a channel reads
  // an earlier one. A row is read only after its write, and written again only
  // after its release.
  gx_ram_1r1w #(
      .WIDTH($bits(gx_wdata_t)),
      .DEPTH(WDB_ROWS)
  ) u_wdb (
      .clk(clk),
      .read_enable(read_grant_valid),
      .read_address(wdb_read_index[read_index][ROW_W-1:0]),
      .read_data(wdb_read_data),
      .write_enable(alloc),
      .write_address(alloc_row),
      .write_data(in_wdata)
  );

  // Queue requests for the decoder
  // An accepted request bypasses the empty queue.
  always_comb begin
    new_ireq = '0;
    new_ireq.op = in_op;
    new_ireq.tag = in_tag;
    new_ireq.line_addr = in_line;
    if (in_op == GX_OP_WRITE) begin
      new_ireq.wdb_index = GX_WDB_W'(alloc_row);
    end
  end

  assign head_present = queue_valid || accept;
  assign ireq = queue_valid ? queue_head : new_ireq;
  assign ireq_valid = head_present && head_may_leave;
  assign handshake = ireq_valid && ireq_ready;
  assign queue_pop = queue_valid && handshake;
  assign queue_push = accept && !(!queue_valid && handshake);

  gx_fifo #(
      .T(gx_ireq_t),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(queue_push),
      .push_ready(queue_push_ready),
      .push_data(new_ireq),
      .pop_valid(queue_valid),
      .pop_ready(queue_pop),
      .pop_data(queue_head),
      .count(queue_count)
  );

  // Arbitrate the write-data read port
  assign read_request   = wdb_read_valid & {NC{running}};
  assign wdb_read_grant = read_grant;

  gx_rr_arb #(
      .N(NC)
  ) u_read_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(read_request),
      .advance(1'b1),
      .grant(read_grant),
      .grant_index(read_index),
      .grant_valid(read_grant_valid)
  );

  // Log dropped requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid <= 1'b0;
      fault <= '0;
    end else begin
      fault_valid <= drop_flushing || drop_no_credit || drop_tag_busy;
      if (in_valid) begin
        fault.code <= drop_flushing ? GX_FAULT_FLUSHING :
            (drop_no_credit ? GX_FAULT_NO_CREDIT : GX_FAULT_TAG_BUSY);
        fault.host <= GX_HOST_W'(HOST);
        fault.tag <= in_tag;
        fault.info <= in_line[GX_AXI_ADDR_W-1:0];
      end
    end
  end

`ifndef SYNTHESIS
  a_credit_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(host_credits) + 32'(owed_credits) + 32'(queue_count) + 32'(req_credit) == DEPTH);

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(host_credits) <= DEPTH && 32'(owed_credits) <= DEPTH);

  a_no_credit_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) req_credit |-> !$past(flush_req));

  a_quiet_at_flush_end :
  assert property (@(posedge clk) disable iff (!rst_n) flush_end |-> !req_credit);

  a_tag_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(tag_count) == $countones(busy));

  a_release_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) tag_release_valid |-> busy[tag_release_tag]);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_push_ready);

  a_ireq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ireq_valid && !ireq_ready |=> ireq_valid && $stable(
      ireq
  ));

  a_read_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_grant_valid |-> 32'(wdb_read_index[read_index]) < WDB_ROWS);

  a_flush_done_clean :
  assert property (@(posedge clk) disable iff (!rst_n) flush_done |-> tag_count == '0);

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_valid, flush_req, tag_release_valid, ireq_ready, wdb_read_valid}
  ));

  if (ROW_PER_TAG) begin : g_tag_row_checks
    // Only rows of outstanding writes are read
    logic [GX_TAGS-1:0] write_tag;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_tag <= '0;
      end else if (accept) begin
        write_tag[in_tag] <= alloc;
      end
    end

    a_read_of_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_grant_valid |-> busy[wdb_read_index[read_index]] && write_tag[wdb_read_index[read_index]]);
  end else begin : g_pool_checks
    logic [$clog2(WDB_ROWS+1)-1:0] rows_held;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rows_held <= '0;
      end else begin
        rows_held <= rows_held + $bits(rows_held)'(alloc) -
            $bits(rows_held)'(g_row_pool.recycle_push);
      end
    end

    a_row_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> g_row_pool.recycle_valid || 32'(g_row_pool.row_bump) < WDB_ROWS);

    a_recycle_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_row_pool.recycle_push |-> g_row_pool.recycle_push_ready);

    a_rows_consistent :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(rows_held) + 32'(g_row_pool.recycle_count) == 32'(g_row_pool.row_bump));

    a_write_limit :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(g_row_pool.writes_out) <= WDB_LIMIT);
  end
`endif

endmodule

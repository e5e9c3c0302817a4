// Host port egress

module gx_host_egress
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter type host_rsp_t = gx_host_rsp_t,
    parameter int unsigned HOST = 0
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the credit timeout is read.
    input gx_regs_t regs,
    // verilator lint_on UNUSEDSIGNAL

    // Host side
    output logic      rsp_valid,
    output host_rsp_t rsp,
    input  logic      rsp_credit,
    input  logic      flush_req,

    // Completions from every channel
    input  logic    [CFG.near_chans+CFG.far_chans-1:0] cpl_valid,
    input  gx_cpl_t [CFG.near_chans+CFG.far_chans-1:0] cpl,
    output logic    [CFG.near_chans+CFG.far_chans-1:0] cpl_ready,

    // Decoder errors
    input logic     derr_valid,
    input gx_derr_t derr,

    // Table-read errors from every bank
    input  logic     [CFG.banks-1:0] terr_valid,
    output logic     [CFG.banks-1:0] terr_ready,
    input  gx_derr_t [CFG.banks-1:0] terr,

    // Releases
    output logic                tag_release_valid,
    output logic [GX_TAG_W-1:0] tag_release_tag,
    output logic                rsp_entry_release,

    // Faults
    output logic      fault_valid,
    output gx_fault_t fault
);

  localparam int unsigned NC = CFG.near_chans + CFG.far_chans;
  localparam int unsigned BANKS = CFG.banks;
  // Entries that cover every tag give each tag a read-return row of its own
  localparam bit ROW_PER_TAG = CFG.rsp_entries >= GX_TAGS;
  localparam int unsigned ROWS = ROW_PER_TAG ? GX_TAGS : CFG.rsp_entries;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  // Every queued response holds a read-return entry or a write-data row, so
  // the queue never needs more than both limits together.
  localparam int unsigned QUEUE_SUM = CFG.rsp_entries + CFG.wdb_entries;
  localparam int unsigned QUEUE_DEPTH = (QUEUE_SUM < GX_TAGS) ? QUEUE_SUM : GX_TAGS;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned CREDIT_W = $clog2(GX_TAGS + 1);
  localparam int unsigned CHAN_INDEX_W = (NC > 1) ? $clog2(NC) : 1;
  localparam int unsigned BANK_INDEX_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam logic [QUEUE_W-1:0] LAST_SLOT = QUEUE_W'(QUEUE_DEPTH - 1);

  typedef logic [ROW_W-1:0] row_t;

  typedef struct packed {
    gx_op_e op;
    logic [GX_TAG_W-1:0] tag;
    gx_status_e status;
  } ready_t;

  if (QUEUE_DEPTH < 2) begin : g_queue_check
    $error("gx_host_egress: the response queue needs at least two slots");
  end

  function automatic logic [QUEUE_W-1:0] next_slot(logic [QUEUE_W-1:0] slot);
    return (slot == LAST_SLOT) ? '0 : slot + QUEUE_W'(1);
  endfunction

  logic running;

  // Channel skid registers
  logic [NC-1:0] skid_valid;
  gx_cpl_t skid[NC];
  logic [NC-1:0] chan_grant;
  logic [CHAN_INDEX_W-1:0] chan_index;
  logic chan_pick;
  gx_cpl_t picked;

  // Completion lane
  logic picked_read;
  logic picked_error;
  logic first_half;
  logic second_half;
  logic push_cpl;
  ready_t cpl_entry;
  logic store_data;
  logic [GX_TAGS-1:0] pair_seen;
  logic [GX_TAGS-1:0] pair_error;

  // Read-return rows
  row_t store_row;
  row_t head_row;
  logic [GX_DATA_W-1:0] read_data;

  // Error lane
  logic derr_held_valid;
  gx_derr_t derr_held;
  logic [BANKS-1:0] bank_grant;
  logic [BANK_INDEX_W-1:0] bank_index;
  logic bank_pick;
  logic push_err;
  ready_t err_entry;

  // Response queue
  ready_t queue[QUEUE_DEPTH];
  logic [QUEUE_W-1:0] queue_write;
  logic [QUEUE_W-1:0] queue_read;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [QUEUE_W-1:0] cpl_slot;
  ready_t head;
  logic head_valid;
  logic head_data;

  // Send stage
  logic [CREDIT_W-1:0] credits;
  logic bypass;
  logic send_head;
  logic send;
  logic drop;
  logic pop;
  logic release_tag;
  gx_op_e rsp_op;
  logic [GX_TAG_W-1:0] rsp_tag;
  gx_status_e rsp_status;
  logic rsp_with_data;
  logic rsp_bypass;
  logic [GX_DATA_W-1:0] bypass_data;

  // Credit stall
  logic waiting;
  logic [31:0] stall_count;
  logic stall_raised;
  logic stall_pending;
  logic [GX_TAG_W-1:0] stall_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Take completions into the skid registers
  // A channel is ready whenever its register is empty or drains this cycle,
  // which depends on registered state only.
  assign cpl_ready = {NC{running}} & (~skid_valid | chan_grant);

  gx_rr_arb #(
      .N(NC)
  ) u_chan_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(skid_valid),
      .advance(1'b1),
      .grant(chan_grant),
      .grant_index(chan_index),
      .grant_valid(chan_pick)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid <= '0;
    end else begin
      skid_valid <= (cpl_valid & cpl_ready) | (skid_valid & ~chan_grant);
    end
  end

  for (genvar c = 0; c < NC; c++) begin : g_skid
    always_ff @(posedge clk) begin
      if (cpl_valid[c] && cpl_ready[c]) begin
        skid[c] <= cpl[c];
      end
    end
  end

  // Merge write pairs
  // The first half of a pair only records its status, and the second half queues
  // the response with the worse of the two.
  assign picked = skid[chan_index];
  assign picked_read = picked.op == GX_OP_READ;
  assign picked_error = picked.status != GX_STATUS_OKAY;
  assign first_half = !picked_read && picked.pair && !pair_seen[picked.tag];
  assign second_half = !picked_read && picked.pair && pair_seen[picked.tag];
  assign push_cpl = chan_pick && !first_half && !bypass;
  assign store_data = chan_pick && picked_read && !picked_error && !bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_seen  <= '0;
      pair_error <= '0;
    end else if (chan_pick && !picked_read && picked.pair) begin
      pair_seen[picked.tag] <= first_half;
      if (first_half) begin
        pair_error[picked.tag] <= picked_error;
      end
    end
  end

  always_comb begin
    cpl_entry.op = picked.op;
    cpl_entry.tag = picked.tag;
    cpl_entry.status = GX_STATUS_OKAY;
    if (picked_error || (second_half && pair_error[picked.tag])) begin
      cpl_entry.status = GX_STATUS_MEM_ERROR;
    end
  end

  // Allocate a read-return row
  // With a row per tag a row is in use exactly while its tag has data waiting,
  // so it needs no free list and no queue field.
  if (ROW_PER_TAG) begin : g_row_per_tag
    assign store_row = row_t'(picked.tag);
    assign head_row  = row_t'(head.tag);
  end else begin : g_row_pool
    logic [ROW_W:0] row_bump;
    row_t row_free_head;
    logic row_free_valid;
    logic row_free_pop;
    logic row_free_push;
    logic row_free_push_ready;
    logic [$clog2(ROWS+1)-1:0] row_free_count;
    row_t slot_row[QUEUE_DEPTH];

    assign store_row = row_free_valid ? row_free_head : row_t'(row_bump);
    assign row_free_pop = store_data && row_free_valid;
    assign row_free_push = pop && head_data;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_bump <= '0;
      end else if (store_data && !row_free_valid) begin
        row_bump <= row_bump + (ROW_W + 1)'(1);
      end
    end

    gx_fifo #(
        .T(row_t),
        .DEPTH(ROWS)
    ) u_row_free (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(row_free_push),
        .push_ready(row_free_push_ready),
        .push_data(head_row),
        .pop_valid(row_free_valid),
        .pop_ready(row_free_pop),
        .pop_data(row_free_head),
        .count(row_free_count)
    );

    // Keep the row of each queued completion beside its slot
    always_ff @(posedge clk) begin
      if (push_cpl) begin
        slot_row[cpl_slot] <= store_row;
      end
    end

    always_comb begin
      head_row = '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        head_row |= slot_row[i] & {ROW_W{queue_read == QUEUE_W'(i)}};
      end
    end
  end

  // Store read data
  // Two ports, because a completion is stored in the cycle that an earlier one
  // is sent. A freed row is allocated again in the next cycle at the earliest.
  gx_ram_1r1w #(
      .WIDTH(GX_DATA_W),
      .DEPTH(ROWS)
  ) u_read_return (
      .clk(clk),
      .read_enable(send_head && head_data),
      .read_address(head_row),
      .read_data(read_data),
      .write_enable(store_data),
      .write_address(store_row),
      .write_data(picked.data)
  );

  // Register decoder errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derr_held_valid <= 1'b0;
      derr_held <= '0;
    end else begin
      derr_held_valid <= derr_valid && running;
      if (derr_valid) begin
        derr_held <= derr;
      end
    end
  end

  // Pick an error response
  // A decoder error arrives at most once a cycle and has no ready, so it
  // always wins the lane. Table errors wait behind it.
  assign terr_ready = {BANKS{running && !derr_held_valid}} & bank_grant;

  gx_rr_arb #(
      .N(BANKS)
  ) u_bank_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(terr_valid & {BANKS{running}}),
      .advance(!derr_held_valid),
      .grant(bank_grant),
      .grant_index(bank_index),
      .grant_valid(bank_pick)
  );

  assign push_err = derr_held_valid || bank_pick;

  always_comb begin
    err_entry = '0;
    if (derr_held_valid) begin
      err_entry.op = derr_held.op;
      err_entry.tag = derr_held.tag;
      err_entry.status = GX_STATUS_ADDR_ERROR;
    end else begin
      err_entry.op = terr[bank_index].op;
      err_entry.tag = terr[bank_index].tag;
      err_entry.status = GX_STATUS_MEM_ERROR;
    end
  end

  // Queue ready responses, two pushes a cycle
  // The queue stays in flops, because it takes two writes a cycle and holds
  // fewer than 4,096 bits.
  assign cpl_slot = push_err ? next_slot(queue_write) : queue_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
      queue_count <= '0;
    end else begin
      if (push_cpl) begin
        queue_write <= next_slot(cpl_slot);
      end else if (push_err) begin
        queue_write <= next_slot(queue_write);
      end
      if (pop) begin
        queue_read <= next_slot(queue_read);
      end
      queue_count <= queue_count + QUEUE_COUNT_W'(push_err) + QUEUE_COUNT_W'(push_cpl)
          - QUEUE_COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push_err) begin
      queue[queue_write] <= err_entry;
    end
    if (push_cpl) begin
      queue[cpl_slot] <= cpl_entry;
    end
  end

  // Read the head
  // An AND-OR select over the slots that exist, because the depth is not a
  // power of two and the read index matches one slot at most.
  always_comb begin
    head = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      head |= queue[i] & {$bits(ready_t) {queue_read == QUEUE_W'(i)}};
    end
  end

  assign head_valid = queue_count != '0;
  assign head_data = (head.op == GX_OP_READ) && (head.status == GX_STATUS_OKAY);

  // Send a completion straight out when nothing is queued
  // The queue is empty and a credit is held, so the completion skips the queue
  // and the read-return buffer, and its data waits in its own register.
  assign bypass = running && chan_pick && !first_half && !flush_req && (credits != '0)
      && (queue_count == '0);

  // Send or drop the head
  // During a flush responses are dropped without credits, and the credits the
  // host gave before are forgotten.
  assign send_head = running && head_valid && !flush_req && (credits != '0);
  assign drop = running && head_valid && flush_req;
  assign send = send_head || bypass;
  assign pop = send_head || drop;
  assign release_tag = pop || bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits <= '0;
    end else if (flush_req) begin
      credits <= '0;
    end else begin
      credits <= credits + CREDIT_W'(rsp_credit) - CREDIT_W'(send);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_op <= GX_OP_READ;
      rsp_tag <= '0;
      rsp_status <= GX_STATUS_OKAY;
      rsp_with_data <= 1'b0;
      rsp_bypass <= 1'b0;
      tag_release_valid <= 1'b0;
      tag_release_tag <= '0;
      rsp_entry_release <= 1'b0;
    end else begin
      rsp_valid <= send;
      rsp_with_data <= (send_head && head_data)
          || (bypass && cpl_entry.op == GX_OP_READ && cpl_entry.status == GX_STATUS_OKAY);
      rsp_bypass <= bypass;
      if (bypass) begin
        rsp_op <= cpl_entry.op;
        rsp_tag <= cpl_entry.tag;
        rsp_status <= cpl_entry.status;
      end else if (send_head) begin
        rsp_op <= head.op;
        rsp_tag <= head.tag;
        rsp_status <= head.status;
      end
      tag_release_valid <= release_tag;
      if (bypass) begin
        tag_release_tag <= cpl_entry.tag;
      end else if (pop) begin
        tag_release_tag <= head.tag;
      end
      rsp_entry_release <= (pop && head.op == GX_OP_READ) || (bypass && picked_read);
    end
  end

  always_ff @(posedge clk) begin
    if (bypass && picked_read) begin
      bypass_data <= picked.data;
    end
  end

  always_comb begin
    rsp = '0;
    rsp.op = rsp_op;
    rsp.tag = rsp_tag;
    rsp.status = rsp_status;
    if (rsp_with_data) begin
      rsp.data = rsp_bypass ? bypass_data : read_data;
    end
  end

  // Time a credit stall
  assign waiting = running && head_valid && !flush_req && (credits == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count <= '0;
      stall_raised <= 1'b0;
      stall_pending <= 1'b0;
      stall_tag <= '0;
    end else begin
      if (pop) begin
        stall_count  <= '0;
        stall_raised <= 1'b0;
      end else if (waiting && !stall_raised) begin
        if (regs.credit_timeout != '0 && stall_count >= regs.credit_timeout) begin
          stall_raised <= 1'b1;
          stall_pending <= 1'b1;
          stall_tag <= head.tag;
        end else if (stall_count != '1) begin
          stall_count <= stall_count + 32'd1;
        end
      end
      if (stall_pending) begin
        stall_pending <= 1'b0;
      end
    end
  end

  // Log credit stalls
  // Memory errors of host accesses are logged by the channel, which knows the
  // AXI address.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid <= 1'b0;
      fault <= '0;
    end else begin
      fault_valid <= stall_pending;
      fault.host  <= GX_HOST_W'(HOST);
      fault.code  <= GX_FAULT_CREDIT_STALL;
      if (stall_pending) begin
        fault.tag  <= stall_tag;
        fault.info <= GX_AXI_ADDR_W'(stall_tag);
      end
    end
  end

`ifndef SYNTHESIS
  logic [GX_TAGS-1:0] queued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      if (pop) begin
        queued[head.tag] <= 1'b0;
      end
      if (push_err) begin
        queued[err_entry.tag] <= 1'b1;
      end
      if (push_cpl) begin
        queued[cpl_entry.tag] <= 1'b1;
      end
    end
  end

  a_one_response_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(push_err && queued[err_entry.tag]) && !(push_cpl && queued[cpl_entry.tag])
        && !(push_err && push_cpl && err_entry.tag == cpl_entry.tag));

  a_bypass_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    bypass |-> !queued[cpl_entry.tag] && !(push_err && err_entry.tag == cpl_entry.tag));

  a_bypass_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    bypass |-> !head_valid && !push_cpl && !store_data);

  c_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) bypass);

  c_bypass_with_error :
  cover property (@(posedge clk) disable iff (!rst_n) bypass && push_err);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(queue_count) + 32'(push_err) + 32'(push_cpl) - 32'(pop) <= QUEUE_DEPTH);

  a_queued_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(queued) == 32'(queue_count));

  a_credit_on_send :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> credits != '0);

  a_one_send :
  assert property (@(posedge clk) disable iff (!rst_n) !(send_head && bypass));

  a_response_had_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(
      credits
  ) != '0 && !$past(
      flush_req
  ));

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(credits) + 32'(rsp_credit) - 32'(send) <= GX_TAGS);

  a_completion_host :
  assert property (@(posedge clk) disable iff (!rst_n) chan_pick |-> 32'(picked.host) == HOST);

  a_read_not_paired :
  assert property (@(posedge clk) disable iff (!rst_n) chan_pick && picked_read |-> !picked.pair);

  a_completion_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    chan_pick |-> picked.status inside {GX_STATUS_OKAY, GX_STATUS_MEM_ERROR});

  a_release_follows_pop :
  assert property (@(posedge clk) disable iff (!rst_n) tag_release_valid == $past(release_tag));

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rsp_credit, flush_req, cpl_valid, derr_valid, terr_valid}
  ));

  if (ROW_PER_TAG) begin : g_tag_row_checks
    // A row holds the data of one read at a time
    logic [GX_TAGS-1:0] row_full;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_full <= '0;
      end else begin
        if (pop && head_data) begin
          row_full[head.tag] <= 1'b0;
        end
        if (store_data) begin
          row_full[picked.tag] <= 1'b1;
        end
      end
    end

    a_row_empty_on_store :
    assert property (@(posedge clk) disable iff (!rst_n) store_data |-> !row_full[picked.tag]);

    a_row_full_on_send :
    assert property (@(posedge clk) disable iff (!rst_n)
      send_head && head_data |-> row_full[head.tag]);
  end else begin : g_pool_checks
    logic [ROW_W:0] rows_held;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rows_held <= '0;
      end else begin
        rows_held <= rows_held + (ROW_W + 1)'(store_data) - (ROW_W + 1)'(g_row_pool.row_free_push);
      end
    end

    a_rows_consistent :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(rows_held) + 32'(g_row_pool.row_free_count) == 32'(g_row_pool.row_bump));

    a_row_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      store_data |-> g_row_pool.row_free_valid || 32'(g_row_pool.row_bump) < ROWS);

    a_row_free_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_row_pool.row_free_push |-> g_row_pool.row_free_push_ready);
  end
`endif

endmodule

// Address decoder and firewall

module gx_decode
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned HOST = 0
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only this host's extents and pool range are read.
    input gx_regs_t regs,
    // verilator lint_on UNUSEDSIGNAL

    // From the ingress
    input  logic     ireq_valid,
    output logic     ireq_ready,
    input  gx_ireq_t ireq,

    // To the bank queues
    output logic     [CFG.banks-1:0] dreq_valid,
    input  logic     [CFG.banks-1:0] dreq_ready,
    output gx_dreq_t                 dreq,

    // Read-return entries
    input logic rsp_entry_release,

    // Errors to the egress
    output logic     derr_valid,
    output gx_derr_t derr,

    // Faults
    output logic      fault_valid,
    output gx_fault_t fault
);

  localparam int unsigned EXTENTS = CFG.extents;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned ENTRIES = CFG.rsp_entries;
  localparam int unsigned WINDOW_W = GX_HPAGE_W + 1;
  localparam int unsigned POOL_END_W = GX_POOL_PAGE_W + 1;
  localparam int unsigned ROOM_W = GX_POOL_PAGE_W + 2;
  localparam logic [POOL_END_W-1:0] POOL_TOP = POOL_END_W'(1) << GX_POOL_PAGE_W;

  typedef logic [GX_POOL_PAGE_W-1:0] page_t;
  typedef logic [WINDOW_W-1:0] window_t;

  if (EXTENTS < 1 || EXTENTS > GX_MAX_EXTENTS) begin : g_extent_check
    $error("gx_decode: extents must be 1 to GX_MAX_EXTENTS");
  end
  if (BANKS != 1 && BANKS != 4) begin : g_bank_check
    $error("gx_decode: the bank hash supports 1 or 4 banks");
  end

  localparam logic [1:0] WARM = 2'd3;

  logic [1:0] warmup;

  // Extent windows
  logic [POOL_END_W:0] pool_sum;
  logic [POOL_END_W-1:0] pool_end;
  window_t limit[EXTENTS];
  page_t below[EXTENTS];
  logic [POOL_END_W-1:0] span[EXTENTS];
  page_t offset[EXTENTS];
  window_t low[EXTENTS];
  window_t high[EXTENTS];

  // Request compare
  logic [GX_HPAGE_W-1:0] hpa_page;
  logic [EXTENTS-1:0] covered;
  logic [EXTENTS-1:0] in_pool;
  logic [EXTENTS-1:0] first;
  logic hit;
  page_t pool_page;
  logic [BANK_W-1:0] bank;

  // Output stage
  logic stage_valid;
  gx_op_e stage_op;
  logic [GX_TAG_W-1:0] stage_tag;
  // The fault info field holds the low bits of the line address only.
  logic [GX_AXI_ADDR_W-1:0] stage_line;
  logic [GX_WDB_W-1:0] stage_wdb_index;
  logic stage_error;
  page_t stage_page;
  logic [BANK_W-1:0] stage_bank;
  logic entry_ok;
  logic stage_leave;
  logic take_entry;
  logic [$clog2(ENTRIES+1)-1:0] entries_free;

  // Wait for the extent windows after reset
  // The windows take three cycles to compute from the registers, so no
  // request is taken before them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warmup <= '0;
    end else if (warmup != WARM) begin
      warmup <= warmup + 2'd1;
    end
  end

  // Precompute the extent windows
  // Each extent gets its limit and the sub-range of pages whose pool page lies
  // in the host's pool range, so the request path only compares. A register
  // change takes three cycles to reach the windows, so software must not
  // change a live extent under traffic.
  assign pool_sum = (POOL_END_W + 1)'(regs.host[HOST].pool_base)
      + (POOL_END_W + 1)'(regs.host[HOST].pool_pages);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_end <= '0;
    end else begin
      pool_end <= (pool_sum > (POOL_END_W + 1)'(POOL_TOP)) ? POOL_TOP : pool_sum[POOL_END_W-1:0];
    end
  end

  for (genvar k = 0; k < EXTENTS; k++) begin : g_extent
    gx_extent_t extent;
    logic signed [ROOM_W-1:0] room;
    logic [POOL_END_W-1:0] count;

    assign extent = regs.host[HOST].extent[k];
    assign count  = extent.page_count;
    assign room   = ROOM_W'(pool_end) - ROOM_W'(extent.pool_page);

    // Pages below the pool range and pages that fit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        limit[k]  <= '0;
        below[k]  <= '0;
        span[k]   <= '0;
        offset[k] <= '0;
      end else begin
        limit[k] <= WINDOW_W'(extent.base_page) + WINDOW_W'(count);
        below[k] <= (extent.pool_page >= regs.host[HOST].pool_base) ? '0 :
            regs.host[HOST].pool_base - extent.pool_page;
        if (room <= 0) begin
          span[k] <= '0;
        end else if (ROOM_W'(count) < room) begin
          span[k] <= count;
        end else begin
          span[k] <= POOL_END_W'(room);
        end
        offset[k] <= extent.base_page[GX_POOL_PAGE_W-1:0] - extent.pool_page;
      end
    end

    // Window in HPA pages
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low[k]  <= '0;
        high[k] <= '0;
      end else begin
        low[k]  <= WINDOW_W'(extent.base_page) + WINDOW_W'(below[k]);
        high[k] <= WINDOW_W'(extent.base_page) + WINDOW_W'(span[k]);
      end
    end

    // Compare the request page
    assign covered[k] = (hpa_page >= extent.base_page) && (WINDOW_W'(hpa_page) < limit[k]);
    assign in_pool[k] = (WINDOW_W'(hpa_page) >= low[k]) && (WINDOW_W'(hpa_page) < high[k]);
  end

  // Take the lowest extent that covers the page
  assign hpa_page = ireq.line_addr[GX_HLINE_W-1:GX_LINE_W];
  assign first = covered & (~covered + EXTENTS'(1));
  assign hit = (first & in_pool) != '0;

  always_comb begin
    pool_page = '0;
    for (int k = 0; k < EXTENTS; k++) begin
      if (first[k]) begin
        pool_page = hpa_page[GX_POOL_PAGE_W-1:0] - offset[k];
      end
    end
  end

  // Hash the table line to a bank
  assign bank = BANK_W'(gx_bank_of(pool_page[GX_SLOT_IN_TLINE_W+:6], BANKS));

  // Hold one request
  assign ireq_ready = (warmup == WARM) && (!stage_valid || stage_leave);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_op <= GX_OP_READ;
      stage_tag <= '0;
      stage_line <= '0;
      stage_wdb_index <= '0;
      stage_error <= 1'b0;
      stage_page <= '0;
      stage_bank <= '0;
    end else begin
      if (ireq_valid && ireq_ready) begin
        stage_valid <= 1'b1;
        stage_op <= ireq.op;
        stage_tag <= ireq.tag;
        stage_line <= ireq.line_addr[GX_AXI_ADDR_W-1:0];
        stage_wdb_index <= ireq.wdb_index;
        stage_error <= !hit;
        stage_page <= pool_page;
        stage_bank <= bank;
      end else if (stage_leave) begin
        stage_valid <= 1'b0;
      end
    end
  end

  // Reserve a read-return entry
  // Every read holds an entry until its response is sent or dropped, an
  // ADDR_ERROR read included, so the egress can bound its response queue.
  assign entry_ok   = (stage_op == GX_OP_WRITE) || (entries_free != '0);
  assign take_entry = stage_leave && (stage_op == GX_OP_READ);

  gx_credit #(
      .MAX (ENTRIES),
      .INIT(ENTRIES)
  ) u_entries (
      .clk  (clk),
      .rst_n(rst_n),
      .take (take_entry),
      .give (rsp_entry_release),
      .avail(entries_free)
  );

  // Pass the request on or answer it with an error
  assign stage_leave = stage_valid && entry_ok && (stage_error || dreq_ready[stage_bank]);

  always_comb begin
    dreq_valid = '0;
    dreq_valid[stage_bank] = stage_valid && !stage_error && entry_ok;
  end

  assign dreq.op = stage_op;
  assign dreq.tag = stage_tag;
  assign dreq.page = stage_page;
  assign dreq.line = stage_line[GX_LINE_W-1:0];
  assign dreq.wdb_index = stage_wdb_index;

  assign derr_valid = stage_valid && stage_error && entry_ok;
  assign derr.op = stage_op;
  assign derr.tag = stage_tag;

  // Log firewall faults
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid <= 1'b0;
      fault <= '0;
    end else begin
      fault_valid <= stage_leave && stage_error;
      if (stage_leave && stage_error) begin
        fault.code <= GX_FAULT_FIREWALL;
        fault.host <= GX_HOST_W'(HOST);
        fault.tag  <= stage_tag;
        fault.info <= stage_line;
      end
    end
  end

`ifndef SYNTHESIS
  a_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dreq_valid));

  a_error_or_pass :
  assert property (@(posedge clk) disable iff (!rst_n) !(derr_valid && dreq_valid != '0));

  a_dreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dreq_valid & ~dreq_ready) != '0 |=> dreq_valid == $past(
      dreq_valid
  ) && $stable(
      dreq
  ));

  // Windows lag the registers by three cycles
  gx_regs_t regs_seen;
  logic [2:0] settle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_seen <= '0;
      settle <= '0;
    end else begin
      regs_seen <= regs;
      settle <= (regs != regs_seen) ? '0 : ((settle == 3'd4) ? settle : settle + 3'd1);
    end
  end

  a_window_in_extent :
  assert property (@(posedge clk) disable iff (!rst_n)
    settle == 3'd4 && ireq_valid |-> (in_pool & ~covered) == '0);

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ireq_valid, dreq_ready, rsp_entry_release}
  ));
`endif

endmodule

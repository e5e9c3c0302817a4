// Proof harness of the bank arbiter

module gx_bank_formal
  import gx_pkg::*;
  import gx_remap_pkg::*;
#(
    parameter int unsigned WEIGHT_LIMIT = 4,
    parameter int unsigned BURST_LIMIT = 4,
    parameter int unsigned WINDOW_LIMIT = 4,
    parameter int unsigned BANK_LAG = 8,
    // Fix the weights, burst and window at the values below
    parameter bit FIXED = 1'b0,
    parameter int unsigned WEIGHT0 = 1,
    parameter int unsigned WEIGHT1 = 1,
    parameter int unsigned BURST = 2,
    parameter int unsigned WINDOW = 1,
    localparam gx_cfg_t CFG = GX_CFG_FORMAL,
    localparam int unsigned HOSTS = CFG.hosts,
    localparam int unsigned NC = CFG.near_chans + CFG.far_chans
) (
    input logic clk,
    input logic rst_n,

    // Free inputs
    input logic [HOSTS-1:0] dreq_valid,
    input gx_dreq_t [HOSTS-1:0] dreq,
    input logic mop_valid,
    input gx_mop_t mop,
    input logic scan_valid,
    input gx_scan_t scan,
    input logic [NC-1:0][HOSTS-1:0] xq_release,
    input logic [HOSTS-1:0][1:0] xq_return,
    input logic [HOSTS-1:0] miss_return,
    input logic [HOSTS-1:0] error_return,
    input logic mop_done,
    input logic [HOSTS-1:0] internal_valid,
    input gx_rop_t [HOSTS-1:0] internal_op,
    input logic [HOSTS-1:0][GX_MISS_W-1:0] free_entry,
    input logic relock_valid,
    input gx_rop_t relock_op,
    input logic [HOSTS-1:0] fill_refund,
    input logic line_change
);

  localparam int unsigned MISS_PER_HOST = 8;
  localparam int unsigned QUEUE_DEPTH = CFG.write_queue_depth;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 6);
  localparam int unsigned SMALL_W = $clog2(WEIGHT_LIMIT);

  logic started = 1'b0;
  gx_regs_t held_regs;
  gx_regs_t regs;
  logic [HOSTS-1:0] dreq_ready;
  logic [HOSTS-1:0] mop_ready;
  logic scan_ready;
  gx_grant_hold_t grant_hold;
  logic grant_valid;
  gx_rop_t grant_op;
  logic [3:0] writer_stage;
  logic address_valid;
  logic [COUNT_W-1:0] queued;
  logic [COUNT_W-1:0] writes_ahead;
  logic queue_pop;
  logic queue_push;
  logic [HOSTS-1:0][GX_WEIGHT_W-1:0] weight;
  logic [HOSTS-1:0][SMALL_W-1:0] small_weight;
  logic [HOSTS-1:0] eligible;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // Hold the registers at any value, with small weights, burst and window
  always_ff @(posedge clk) begin
    held_regs <= held_regs;
  end

  always_comb begin
    regs = held_regs;
    if (FIXED) begin
      regs.host[0].weight = GX_WEIGHT_W'(WEIGHT0);
      regs.host[1].weight = GX_WEIGHT_W'(WEIGHT1);
      regs.rate_burst = GX_RATE_BURST_W'(BURST);
      regs.rate_window = GX_RATE_WINDOW_W'(WINDOW);
    end
  end

  m_burst_small :
  assume property (@(posedge clk) 32'(regs.rate_burst) < BURST_LIMIT);

  m_window_small :
  assume property (@(posedge clk) 32'(regs.rate_window) < WINDOW_LIMIT);

  for (genvar h = 0; h < HOSTS; h++) begin : g_weight
    assign weight[h] = regs.host[h].weight;

    m_weight_small :
    assume property (@(posedge clk) 32'(weight[h]) < WEIGHT_LIMIT);

    m_internal_host :
    assume property (@(posedge clk) !internal_valid[h] || internal_op[h].host == GX_HOST_W'(h));

    m_internal_kind :
    assume property (@(posedge clk) 32'(internal_op[h].kind) <= 32'(GX_ROP_VISIT));
  end

  // Name only hosts of this build
  m_mop_host :
  assume property (@(posedge clk) !mop_valid || 32'(mop.host) < HOSTS);

  m_scan_host :
  assume property (@(posedge clk) !scan_valid || 32'(scan.host) < HOSTS);

  m_relock_host :
  assume property (@(posedge clk) !relock_valid || 32'(relock_op.host) < HOSTS);

  m_relock_kind :
  assume property (@(posedge clk) relock_op.kind == GX_ROP_RELOCK);

  // Finish only migration operations and visits that are pending
  m_done_pending :
  assume property (@(posedge clk) !mop_done || u_bank.mop_pending != '0);

  // Return no credit that was not taken
  // The sub-queue counter starts with one spare place above the depth, so
  // the limit must include it, or no trace passes reset.
  for (genvar h = 0; h < HOSTS; h++) begin : g_credit
    m_xq_credit :
    assume property (@(posedge clk) 32'(u_bank.xq_avail[h]) + 32'(u_bank.xq_give[h])
        <= CFG.xq_depth + u_bank.XQ_SPARE + 32'(u_bank.xq_take[h]));

    m_miss_credit :
    assume property (@(posedge clk) 32'(u_bank.miss_avail[h]) + 32'(u_bank.miss_give[h])
        <= MISS_PER_HOST + 32'(u_bank.miss_take[h]));
  end

  // Model the write queue of the bank
  // Every granted operation passes four pipeline stages, and one that can
  // write a line may add it to the queue at the last. The head is written in
  // a cycle without a read, that is, after a cycle without a grant.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_stage <= '0;
      address_valid <= 1'b0;
      queued <= '0;
    end else begin
      writer_stage <= {writer_stage[2:0], grant_valid && rop_writes_line(grant_op.kind)};
      address_valid <= grant_valid;
      queued <= queued + COUNT_W'(queue_push) - COUNT_W'(queue_pop);
    end
  end

  assign queue_push = writer_stage[3] && line_change;
  assign queue_pop = queued != '0 && !address_valid;
  assign writes_ahead = COUNT_W'($countones(writer_stage));

  always_comb begin
    grant_hold.waiting = queued > COUNT_W'(queue_pop);
    grant_hold.no_room = 32'(queued) - 32'(queue_pop) + 32'(writes_ahead) + 1 > QUEUE_DEPTH;
  end

  gx_bank_queue #(
      .CFG(CFG),
      .MISS_PER_HOST(MISS_PER_HOST)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .dreq_valid(dreq_valid),
      .dreq_ready(dreq_ready),
      .dreq(dreq),
      .mop_valid(mop_valid),
      .mop(mop),
      .mop_ready(mop_ready),
      .scan_valid(scan_valid),
      .scan_ready(scan_ready),
      .scan(scan),
      .xq_release(xq_release),
      .xq_return(xq_return),
      .miss_return(miss_return),
      .error_return(error_return),
      .mop_done(mop_done),
      .internal_valid(internal_valid),
      .internal_op(internal_op),
      .free_entry(free_entry),
      .relock_valid(relock_valid),
      .relock_op(relock_op),
      .grant_hold(grant_hold),
      .fill_refund(fill_refund),
      .grant_valid(grant_valid),
      .grant_op(grant_op)
  );

  // Check that the room rule keeps the queue within its depth
  a_queue_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queued) <= QUEUE_DEPTH);

  assign eligible = u_bank.host_request & ~u_bank.held;

  // Pass the weights at the width the limit needs
  for (genvar h = 0; h < HOSTS; h++) begin : g_small
    assign small_weight[h] = weight[h][SMALL_W-1:0];
  end

  gx_bank_props #(
      .HOSTS(HOSTS),
      .WEIGHT_W(SMALL_W),
      .BANK_LAG(BANK_LAG)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .eligible(eligible),
      .grant_host(u_bank.grant_host),
      .granted_host(u_bank.granted_host),
      .grant_relock(u_bank.grant_relock),
      .charge(u_bank.rate_charge),
      .weight(small_weight),
      .burst(u_bank.bank_burst)
  );

  // Reach a wait with a visit in it and one with a write bubble in it
  c_wait_with_visit :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_bank.grant_visit && u_props.checked[0] && 32'(u_props.run_now[0]) >= 2);

  c_wait_with_bubble :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_bank.bubble && u_bank.host_request[0] && u_bank.in_rate[0] && u_props.checked[0]);

endmodule

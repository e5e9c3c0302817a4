// Channel head selection for one direction

module gx_chan_select
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned HASH_W = 12
) (
    input logic clk,
    input logic rst_n,

    // Candidate of every sub-queue, indexed bank * hosts + host
    input logic     [CFG.banks*CFG.hosts-1:0]             cand_valid,
    input gx_xreq_t [CFG.banks*CFG.hosts-1:0]             cand_entry,
    input logic     [CFG.banks*CFG.hosts-1:0]             cand_spec,
    input logic     [CFG.banks*CFG.hosts-1:0]             cand_charged,
    input logic     [CFG.banks*CFG.hosts-1:0][HASH_W-1:0] cand_hash,

    input logic [       CFG.hosts-1:0][GX_WEIGHT_W-1:0] weight,
    input logic [ GX_RATE_BURST_W-1:0]                  rate_burst,
    input logic [GX_RATE_WINDOW_W-1:0]                  rate_window,

    // The pick was loaded into the issue stage
    input logic load,
    input logic [CFG.hosts-1:0] refund,
    input logic [CFG.hosts-1:0] charge,
    // The cycle was offered to hosts, and hosts with nothing queued
    input logic offered,
    input logic [CFG.hosts-1:0] empty,

    output logic [CFG.hosts-1:0] in_rate,

    output logic                                        pick_valid,
    output logic     [gx_log2(CFG.banks*CFG.hosts)-1:0] pick_queue,
    output gx_xreq_t                                    pick_entry,
    output logic                                        pick_spec,
    output logic                                        pick_charged,
    output logic     [                      HASH_W-1:0] pick_hash
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned HOST_W = gx_log2(HOSTS);
  localparam int unsigned BANK_W = gx_log2(BANKS);
  localparam int unsigned QUEUE_W = gx_log2(BANKS * HOSTS);
  localparam logic [BANK_W-1:0] LAST_BANK = BANK_W'(BANKS - 1);

  logic [HOSTS-1:0][BANKS-1:0] bank_request;
  logic [HOSTS-1:0][BANK_W-1:0] bank_pointer;
  logic [HOSTS-1:0][BANK_W-1:0] bank_pick;
  logic [HOSTS-1:0] host_eligible;
  logic [HOSTS-1:0] tier_eligible;
  logic [HOSTS-1:0][1:0] rate_charge;
  logic [HOSTS-1:0] host_costly;
  gx_xreq_t [HOSTS-1:0] host_entry;
  logic [HOSTS-1:0][HASH_W-1:0] host_hash;
  logic [HOSTS-1:0] host_spec;
  logic [HOSTS-1:0][QUEUE_W-1:0] host_queue;
  logic grant_valid;
  logic [HOST_W-1:0] grant_host;
  logic [HOSTS-1:0] grant_onehot;

  // Sort requests by host and bank
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      for (int b = 0; b < BANKS; b++) begin
        bank_request[h][b] = cand_valid[b*HOSTS+h];
      end
      host_eligible[h] = (bank_request[h] != '0);
    end
  end

  // Take each host's candidate beside the arbiter
  // The grant then picks among eight hosts, not among every sub-queue.
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      host_queue[h]  = QUEUE_W'(int'(bank_pick[h]) * HOSTS + h);
      host_costly[h] = cand_charged[int'(bank_pick[h])*HOSTS+h];
      host_entry[h]  = cand_entry[int'(bank_pick[h])*HOSTS+h];
      host_hash[h]   = cand_hash[int'(bank_pick[h])*HOSTS+h];
      host_spec[h]   = cand_spec[int'(bank_pick[h])*HOSTS+h];
    end
  end

  // Rotate over each host's banks
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      logic found_upper;
      found_upper  = 1'b0;
      bank_pick[h] = '0;
      for (int b = BANKS - 1; b >= 0; b--) begin
        if (bank_request[h][b] && BANK_W'(b) >= bank_pointer[h]) begin
          bank_pick[h] = BANK_W'(b);
          found_upper  = 1'b1;
        end
      end
      if (!found_upper) begin
        for (int b = BANKS - 1; b >= 0; b--) begin
          if (bank_request[h][b]) begin
            bank_pick[h] = BANK_W'(b);
          end
        end
      end
    end
  end

  // Charge the grant and the class work of each host
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      rate_charge[h] = 2'(load && grant_onehot[h] && host_costly[h]) + 2'(charge[h]);
    end
  end

  // Rank hosts by their rate
  gx_rate_tier #(
      .HOSTS(HOSTS),
      .WEIGHT_W(GX_WEIGHT_W),
      .BURST_W(GX_RATE_BURST_W),
      .WINDOW_W(GX_RATE_WINDOW_W),
      .CHARGE_W(2)
  ) u_rate (
      .clk(clk),
      .rst_n(rst_n),
      .weight(weight),
      .burst(rate_burst),
      .window(rate_window),
      .offered(offered),
      .charge(rate_charge),
      .refund(refund),
      .empty(empty),
      .request(host_eligible),
      .in_rate(in_rate),
      .tiered(tier_eligible)
  );

  // Arbitrate between the hosts of the tier served
  gx_chan_wdrr #(
      .HOSTS(HOSTS),
      .WEIGHT_W(GX_WEIGHT_W),
      .CREDIT_W(12)
  ) u_wdrr (
      .clk(clk),
      .rst_n(rst_n),
      .eligible(tier_eligible),
      .weight(weight),
      .load(load),
      .costly(host_costly),
      .charge(charge),
      .grant_valid(grant_valid),
      .grant_host(grant_host),
      .grant_onehot(grant_onehot)
  );

  // Select the winning sub-queue
  always_comb begin
    pick_queue = '0;
    pick_entry = '0;
    pick_hash = '0;
    pick_spec = 1'b0;
    pick_charged = 1'b0;
    for (int h = 0; h < HOSTS; h++) begin
      pick_queue |= host_queue[h] & {QUEUE_W{grant_onehot[h]}};
      pick_entry |= host_entry[h] & {$bits(gx_xreq_t) {grant_onehot[h]}};
      pick_hash |= host_hash[h] & {HASH_W{grant_onehot[h]}};
      pick_spec |= host_spec[h] && grant_onehot[h];
      pick_charged |= host_costly[h] && grant_onehot[h];
    end
  end

  assign pick_valid = grant_valid;

  // Move past the bank that was loaded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_pointer <= '0;
    end else if (load) begin
      bank_pointer[grant_host] <= (bank_pick[grant_host] == LAST_BANK)
          ? '0 : bank_pick[grant_host] + BANK_W'(1);
    end
  end

`ifndef SYNTHESIS
  a_pick_requested :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> cand_valid[pick_queue]);

  a_load_picked :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> pick_valid);

  a_tier_served_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && (host_eligible & in_rate) != '0 |-> in_rate[grant_host]);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({cand_valid, load, offered}));
`endif

endmodule

// Channel bench harness

// The including bench defines DUT_NEAR, DUT_CHAN and MEMORY_SEED, and sets the
// memory with set_memory.

localparam gx_cfg_t CFG = GX_CFG_LARGE;
localparam int HOSTS = CFG.hosts;
localparam int BANKS = CFG.banks;
localparam int QUEUES = BANKS * HOSTS;
localparam int PORTS = BANKS + 2;
localparam int MIGRATE_PORT = BANKS;
localparam int SLOTS = CFG.slots;
localparam int DEPTH = CFG.xq_depth;
localparam int POOL = CFG.trackers - CFG.table_trackers - CFG.copy_trackers;

// Clock and reset
logic clk = 1'b0;
logic rst_n = 1'b0;
always #1 clk = !clk;

// Device under test
gx_regs_t regs;
logic [BANKS-1:0] xq_valid;
gx_xreq_t [BANKS-1:0] xq;
logic [BANKS-1:0][HOSTS-1:0] xq_release;
logic [PORTS-1:0] creq_valid;
logic [PORTS-1:0] creq_ready;
gx_creq_t [PORTS-1:0] creq;
logic cres_valid;
gx_cres_t cres;
gx_slot_view_t [SLOTS-1:0] slot_view;
logic held_done_valid;
logic [GX_SLOT_W-1:0] held_done_slot;
logic wdb_read_valid;
logic [GX_HOST_W-1:0] wdb_read_host;
logic [GX_WDB_W-1:0] wdb_read_index;
logic [HOSTS-1:0] wdb_read_grant;
gx_wdata_t [HOSTS-1:0] wdb_read_data;
logic [HOSTS-1:0] cpl_valid;
gx_cpl_t [HOSTS-1:0] cpl;
logic [HOSTS-1:0] cpl_ready;
logic [GX_EPOCHS-1:0][1:0] epoch_done;
gx_axi_req_t axi_req;
gx_axi_rsp_t axi_rsp;
logic fault_valid;
gx_fault_t fault;
logic [1:0] fault_lost;

gx_chan #(
    .CFG (CFG),
    .NEAR(DUT_NEAR),
    .CHAN(DUT_CHAN)
) dut (
    .clk(clk),
    .rst_n(rst_n),
    .regs(regs),
    .xq_valid(xq_valid),
    .xq(xq),
    .xq_release(xq_release),
    .creq_valid(creq_valid),
    .creq_ready(creq_ready),
    .creq_host_ready(),
    .creq(creq),
    .cres_valid(cres_valid),
    .cres(cres),
    .slot_view(slot_view),
    .held_done_valid(held_done_valid),
    .held_done_slot(held_done_slot),
    .wdb_read_valid(wdb_read_valid),
    .wdb_read_host(wdb_read_host),
    .wdb_read_index(wdb_read_index),
    .wdb_read_grant(wdb_read_grant),
    .wdb_read_data(wdb_read_data),
    .cpl_valid(cpl_valid),
    .cpl(cpl),
    .cpl_ready(cpl_ready),
    .epoch_done(epoch_done),
    .axi_req(axi_req),
    .axi_rsp(axi_rsp),
    .fault_valid(fault_valid),
    .fault(fault),
    .fault_lost(fault_lost)
);

// Memory model, reset with the block
int unsigned latency_min;
int unsigned latency_max;
int unsigned b_delay_max;
int unsigned ready_percent;
caddr_t poison_mask;
caddr_t poison_match;
logic poison_enable;
logic aw_after_w = 1'b0;
logic hold_responses = 1'b0;
int unsigned memory_errors;
int unsigned memory_outstanding;

// Set the latencies and ready rate, with no poisoned lines
task automatic set_memory(int unsigned low, int unsigned high, int unsigned b_delay,
                          int unsigned ready);
  latency_min   = low;
  latency_max   = high;
  b_delay_max   = b_delay;
  ready_percent = ready;
  poison_mask   = '0;
  poison_match  = '0;
  poison_enable = 1'b0;
endtask

tb_chan_mem #(
    .MAX_OUTSTANDING(256),
    .SEED(MEMORY_SEED)
) u_memory (
    .clk(clk),
    .rst_n(rst_n),
    .axi_req(axi_req),
    .axi_rsp(axi_rsp),
    .latency_min(latency_min),
    .latency_max(latency_max),
    .b_delay_max(b_delay_max),
    .ready_percent(ready_percent),
    .poison_mask(poison_mask),
    .poison_match(poison_match),
    .poison_enable(poison_enable),
    .aw_after_w(aw_after_w),
    .hold_responses(hold_responses),
    .errors(memory_errors),
    .outstanding(memory_outstanding)
);

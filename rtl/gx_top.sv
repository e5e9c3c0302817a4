// Groix-MTC top level

module gx_top
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter type host_req_t = gx_host_req_t,
    parameter type host_rsp_t = gx_host_rsp_t,
    parameter type axi_req_t = gx_axi_req_t,
    parameter type axi_rsp_t = gx_axi_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Host ports
    input  logic      [CFG.hosts-1:0] host_req_valid,
    input  host_req_t [CFG.hosts-1:0] host_req,
    output logic      [CFG.hosts-1:0] host_req_credit,
    output logic      [CFG.hosts-1:0] host_rsp_valid,
    output host_rsp_t [CFG.hosts-1:0] host_rsp,
    input  logic      [CFG.hosts-1:0] host_rsp_credit,
    input  logic      [CFG.hosts-1:0] flush_req,
    output logic      [CFG.hosts-1:0] flush_done,

    // Memory channels
    output axi_req_t [CFG.near_chans-1:0] near_axi_req,
    input  axi_rsp_t [CFG.near_chans-1:0] near_axi_rsp,
    output axi_req_t [ CFG.far_chans-1:0] far_axi_req,
    input  axi_rsp_t [ CFG.far_chans-1:0] far_axi_rsp,

    // Control
    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);

  localparam int unsigned Hosts = CFG.hosts;
  localparam int unsigned Banks = CFG.banks;
  localparam int unsigned NearChans = CFG.near_chans;
  localparam int unsigned Chans = CFG.near_chans + CFG.far_chans;
  localparam int unsigned Slots = CFG.slots;
  localparam int unsigned ClassPorts = CFG.banks + 2;
  localparam int unsigned MigratePort = CFG.banks;
  localparam int unsigned EpochPort = CFG.banks + 1;

  // Fault sources: ingress, decoder and egress of every host, then banks,
  // channels, the migration engine and the epoch manager
  localparam int unsigned FaultIngress = 0;
  localparam int unsigned FaultDecode = Hosts;
  localparam int unsigned FaultEgress = 2 * Hosts;
  localparam int unsigned FaultBank = 3 * Hosts;
  localparam int unsigned FaultChan = 3 * Hosts + Banks;
  localparam int unsigned FaultMigrate = 3 * Hosts + Banks + Chans;
  localparam int unsigned FaultEpoch = FaultMigrate + 1;
  localparam int unsigned Faults = FaultEpoch + 1;
  localparam int unsigned Fatals = Banks + 1;

  // Lost-fault flags: every queue of each bank's walker, the read and write
  // queues of every channel, then the list faults of the epoch manager
  localparam int unsigned BankLost = NearChans + 1;
  localparam int unsigned ChanLost = 2;
  localparam int unsigned EpochLost = NearChans + 1;
  localparam int unsigned Lost = Banks * BankLost + Chans * ChanLost + EpochLost;

  // Configuration ranges
  gx_cfg_check #(.CFG(CFG)) u_cfg_check ();

  // Control and status
  gx_regs_t regs;
  logic fatal;
  logic init_start;
  logic init_done;
  logic [Faults-1:0] fault_valid;
  gx_fault_t [Faults-1:0] fault;
  logic [Banks-1:0][BankLost-1:0] bank_fault_lost;
  logic [Chans-1:0][ChanLost-1:0] chan_fault_lost;
  logic [EpochLost-1:0] epoch_fault_lost;
  logic [Lost-1:0] fault_lost;
  logic [Fatals-1:0] fatal_set;

  // Host front end
  logic [Hosts-1:0] ireq_valid;
  logic [Hosts-1:0] ireq_ready;
  gx_ireq_t [Hosts-1:0] ireq;
  logic [Hosts-1:0][Banks-1:0] dreq_valid;
  logic [Hosts-1:0][Banks-1:0] dreq_ready;
  gx_dreq_t [Hosts-1:0] dreq;
  logic [Hosts-1:0] derr_valid;
  gx_derr_t [Hosts-1:0] derr;
  logic [Hosts-1:0] tag_release_valid;
  logic [Hosts-1:0][GX_TAG_W-1:0] tag_release_tag;
  logic [Hosts-1:0] rsp_entry_release;
  logic [Hosts-1:0][Chans-1:0] ingress_wdb_valid;
  logic [Hosts-1:0][Chans-1:0][GX_WDB_W-1:0] ingress_wdb_index;
  logic [Hosts-1:0][Chans-1:0] ingress_wdb_grant;
  gx_wdata_t [Hosts-1:0] ingress_wdb_data;
  logic [Hosts-1:0][Chans-1:0] egress_cpl_valid;
  gx_cpl_t [Hosts-1:0][Chans-1:0] egress_cpl;
  logic [Hosts-1:0][Chans-1:0] egress_cpl_ready;
  logic [Hosts-1:0][Banks-1:0] egress_terr_valid;
  logic [Hosts-1:0][Banks-1:0] egress_terr_ready;
  gx_derr_t [Hosts-1:0][Banks-1:0] egress_terr;

  // Banks
  logic [Banks-1:0][Hosts-1:0] bank_dreq_valid;
  logic [Banks-1:0][Hosts-1:0] bank_dreq_ready;
  gx_dreq_t [Banks-1:0][Hosts-1:0] bank_dreq;
  logic [Banks-1:0][Chans-1:0] bank_xq_valid;
  gx_xreq_t [Banks-1:0][Chans-1:0] bank_xq;
  logic [Banks-1:0][Chans-1:0][Hosts-1:0] bank_xq_release;
  logic [Banks-1:0][1:0] epoch_add;
  logic [Banks-1:0] mev_valid;
  gx_mev_t [Banks-1:0] mev;
  logic [Banks-1:0] mop_valid;
  gx_mop_t [Banks-1:0] mop;
  logic [Banks-1:0][Hosts-1:0] mop_ready;
  logic [Banks-1:0][NearChans-1:0] walker_creq_valid;
  logic [Banks-1:0][NearChans-1:0] walker_creq_ready;
  logic [Banks-1:0][NearChans-1:0][Hosts-1:0] walker_creq_host_ready;
  gx_creq_t [Banks-1:0][NearChans-1:0] walker_creq;
  logic [Banks-1:0][Hosts-1:0] bank_terr_valid;
  logic [Banks-1:0][Hosts-1:0] bank_terr_ready;
  gx_derr_t [Banks-1:0][Hosts-1:0] bank_terr;
  logic [Banks-1:0] bank_init_done;
  logic [Banks-1:0] scan_valid;
  logic [Banks-1:0] scan_ready;
  gx_scan_t scan;
  logic [Banks-1:0] scan_done_valid;
  gx_scan_result_t [Banks-1:0] scan_done;
  logic [Banks-1:0] touch_valid;
  gx_touch_t [Banks-1:0] touch;

  // Channels
  axi_req_t [Chans-1:0] axi_req;
  axi_rsp_t [Chans-1:0] axi_rsp;
  logic [Chans-1:0][Banks-1:0] chan_xq_valid;
  gx_xreq_t [Chans-1:0][Banks-1:0] chan_xq;
  logic [Chans-1:0][Banks-1:0][Hosts-1:0] chan_xq_release;
  logic [Chans-1:0][ClassPorts-1:0] creq_valid;
  logic [Chans-1:0][ClassPorts-1:0] creq_ready;
  // verilator lint_off UNUSEDSIGNAL
  // The far channels take no table reads.
  logic [Chans-1:0][Hosts-1:0] creq_host_ready;
  // verilator lint_on UNUSEDSIGNAL
  gx_creq_t [Chans-1:0][ClassPorts-1:0] creq;
  logic [Chans-1:0] cres_valid;
  gx_cres_t [Chans-1:0] cres;
  logic [Chans-1:0] held_done_valid;
  logic [Chans-1:0][GX_SLOT_W-1:0] held_done_slot;
  logic [Chans-1:0] wdb_read_valid;
  logic [Chans-1:0][GX_HOST_W-1:0] wdb_read_host;
  logic [Chans-1:0][GX_WDB_W-1:0] wdb_read_index;
  logic [Chans-1:0][Hosts-1:0] wdb_read_grant;
  logic [Chans-1:0][Hosts-1:0] cpl_valid;
  gx_cpl_t [Chans-1:0][Hosts-1:0] cpl;
  logic [Chans-1:0][Hosts-1:0] cpl_ready;
  logic [Chans-1:0][GX_EPOCHS-1:0][1:0] epoch_done;

  // Migration, epochs and policy
  gx_slot_view_t [Slots-1:0] slot_view;
  logic [Chans-1:0] migrate_creq_valid;
  logic [Chans-1:0] migrate_creq_ready;
  gx_creq_t [Chans-1:0] migrate_creq;
  logic [NearChans-1:0] epoch_creq_valid;
  logic [NearChans-1:0] epoch_creq_ready;
  gx_creq_t [NearChans-1:0] epoch_creq;
  logic [GX_EPOCH_W-1:0] epoch_current;
  logic epoch_advance;
  logic [1:0] frame_pop_valid;
  logic [1:0] frame_pop_ready;
  logic [1:0][GX_FRAME_W-1:0] frame_pop;
  logic frame_return_valid;
  gx_frame_t frame_return;
  logic dfree_valid;
  gx_frame_t dfree;
  logic [GX_COUNT_W-1:0] free_near;
  logic [GX_COUNT_W-1:0] free_far;
  logic [GX_COUNT_W-1:0] dfq_count;
  logic cand_read_valid;
  logic [GX_HOST_W-1:0] cand_read_host;
  logic [5:0] cand_read_index;
  logic cand_data_valid;
  logic [GX_HOST_W-1:0] cand_data_host;
  logic [5:0] cand_data_index;
  gx_hot_entry_t cand_data;
  logic forget_valid;
  logic [GX_HOST_W-1:0] forget_host;
  logic [GX_POOL_PAGE_W-1:0] forget_page;
  logic [Hosts-1:0][GX_HIST_BINS-1:0][GX_HIST_W-1:0] hist;
  logic [2:0] sample_drops;
  logic [Hosts-1:0] cold_valid;
  gx_cold_entry_t [Hosts-1:0] cold_head;
  logic [Hosts-1:0] cold_take;
  logic [4:0] host_threshold[Hosts];
  logic mreq_valid;
  logic mreq_ready;
  gx_mreq_t mreq;
  logic mdone_valid;
  gx_mdone_t mdone;
  logic cmd_valid;
  logic cmd_ready;
  gx_cmd_t cmd;
  logic cmd_cpl_valid;
  gx_cmd_cpl_t cmd_cpl;
  logic [GX_COUNT_W-1:0] host_near_occupancy[Hosts];
  logic [GX_COUNT_W-1:0] host_reservation[Hosts];
  logic [GX_COUNT_W-1:0] host_cap[Hosts];
  logic [15:0] host_budget_left[Hosts];

  // Host ports
  for (genvar h = 0; h < Hosts; h++) begin : g_host

    // Route the channels' write-data reads and completions of this host
    for (genvar c = 0; c < Chans; c++) begin : g_chan_route
      assign ingress_wdb_valid[h][c] = wdb_read_valid[c] && (wdb_read_host[c] == GX_HOST_W'(h));
      assign ingress_wdb_index[h][c] = wdb_read_index[c];
      assign egress_cpl_valid[h][c] = cpl_valid[c][h];
      assign egress_cpl[h][c] = cpl[c][h];
    end

    for (genvar b = 0; b < Banks; b++) begin : g_bank_route
      assign egress_terr_valid[h][b] = bank_terr_valid[b][h];
      assign egress_terr[h][b] = bank_terr[b][h];
    end

    gx_host_ingress #(
        .CFG(CFG),
        .host_req_t(host_req_t),
        .HOST(h)
    ) u_ingress (
        .clk(clk),
        .rst_n(rst_n),
        .regs(regs),
        .req(host_req[h]),
        .req_valid(host_req_valid[h]),
        .req_credit(host_req_credit[h]),
        .flush_req(flush_req[h]),
        .flush_done(flush_done[h]),
        .ireq_valid(ireq_valid[h]),
        .ireq_ready(ireq_ready[h]),
        .ireq(ireq[h]),
        .wdb_read_valid(ingress_wdb_valid[h]),
        .wdb_read_index(ingress_wdb_index[h]),
        .wdb_read_grant(ingress_wdb_grant[h]),
        .wdb_read_data(ingress_wdb_data[h]),
        .tag_release_valid(tag_release_valid[h]),
        .tag_release_tag(tag_release_tag[h]),
        .fault_valid(fault_valid[FaultIngress+h]),
        .fault(fault[FaultIngress+h])
    );

    gx_decode #(
        .CFG (CFG),
        .HOST(h)
    ) u_decode (
        .clk(clk),
        .rst_n(rst_n),
        .regs(regs),
        .ireq_valid(ireq_valid[h]),
        .ireq_ready(ireq_ready[h]),
        .ireq(ireq[h]),
        .dreq_valid(dreq_valid[h]),
        .dreq_ready(dreq_ready[h]),
        .dreq(dreq[h]),
        .rsp_entry_release(rsp_entry_release[h]),
        .derr_valid(derr_valid[h]),
        .derr(derr[h]),
        .fault_valid(fault_valid[FaultDecode+h]),
        .fault(fault[FaultDecode+h])
    );

    gx_host_egress #(
        .CFG(CFG),
        .host_rsp_t(host_rsp_t),
        .HOST(h)
    ) u_egress (
        .clk(clk),
        .rst_n(rst_n),
        .regs(regs),
        .rsp_valid(host_rsp_valid[h]),
        .rsp(host_rsp[h]),
        .rsp_credit(host_rsp_credit[h]),
        .flush_req(flush_req[h]),
        .cpl_valid(egress_cpl_valid[h]),
        .cpl(egress_cpl[h]),
        .cpl_ready(egress_cpl_ready[h]),
        .derr_valid(derr_valid[h]),
        .derr(derr[h]),
        .terr_valid(egress_terr_valid[h]),
        .terr_ready(egress_terr_ready[h]),
        .terr(egress_terr[h]),
        .tag_release_valid(tag_release_valid[h]),
        .tag_release_tag(tag_release_tag[h]),
        .rsp_entry_release(rsp_entry_release[h]),
        .fault_valid(fault_valid[FaultEgress+h]),
        .fault(fault[FaultEgress+h])
    );
  end

  // Remap banks
  for (genvar b = 0; b < Banks; b++) begin : g_bank

    // Gather the decoders' requests, credits and error answers of this bank
    for (genvar h = 0; h < Hosts; h++) begin : g_host_route
      assign bank_dreq_valid[b][h] = dreq_valid[h][b];
      assign dreq_ready[h][b] = bank_dreq_ready[b][h];
      assign bank_dreq[b][h] = dreq[h];
      assign bank_terr_ready[b][h] = egress_terr_ready[h][b];
    end

    for (genvar c = 0; c < Chans; c++) begin : g_chan_route
      assign bank_xq_release[b][c] = chan_xq_release[c][b];
    end

    gx_remap_bank #(
        .CFG (CFG),
        .BANK(b)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .regs(regs),
        .dreq_valid(bank_dreq_valid[b]),
        .dreq_ready(bank_dreq_ready[b]),
        .dreq(bank_dreq[b]),
        .mop_valid(mop_valid[b]),
        .mop(mop[b]),
        .mop_ready(mop_ready[b]),
        .xq_valid(bank_xq_valid[b]),
        .xq(bank_xq[b]),
        .xq_release(bank_xq_release[b]),
        .epoch_current(epoch_current),
        .epoch_add(epoch_add[b]),
        .slot_view(slot_view),
        .mev_valid(mev_valid[b]),
        .mev(mev[b]),
        .creq_valid(walker_creq_valid[b]),
        .creq_ready(walker_creq_ready[b]),
        .creq(walker_creq[b]),
        .creq_host_ready(walker_creq_host_ready[b]),
        .cres_valid(cres_valid[NearChans-1:0]),
        .cres(cres[NearChans-1:0]),
        .terr_valid(bank_terr_valid[b]),
        .terr_ready(bank_terr_ready[b]),
        .terr(bank_terr[b]),
        .scan_valid(scan_valid[b]),
        .scan_ready(scan_ready[b]),
        .scan(scan),
        .scan_done_valid(scan_done_valid[b]),
        .scan_done(scan_done[b]),
        .touch_valid(touch_valid[b]),
        .touch(touch[b]),
        .init_start(init_start),
        .init_done(bank_init_done[b]),
        .fatal_set(fatal_set[b]),
        .fault_valid(fault_valid[FaultBank+b]),
        .fault(fault[FaultBank+b]),
        .fault_lost(bank_fault_lost[b])
    );
  end

  assign init_done = &bank_init_done;

  // Memory channels
  for (genvar c = 0; c < Chans; c++) begin : g_chan

    // Route appends, class requests and write data to this channel
    for (genvar b = 0; b < Banks; b++) begin : g_bank_route
      assign chan_xq_valid[c][b] = bank_xq_valid[b][c];
      assign chan_xq[c][b] = bank_xq[b][c];
      if (c < NearChans) begin : g_walker
        assign creq_valid[c][b] = walker_creq_valid[b][c];
        assign creq[c][b] = walker_creq[b][c];
        assign walker_creq_ready[b][c] = creq_ready[c][b];
        assign walker_creq_host_ready[b][c] = creq_host_ready[c];
      end else begin : g_no_walker
        assign creq_valid[c][b] = 1'b0;
        assign creq[c][b] = '0;
      end
    end

    assign creq_valid[c][MigratePort] = migrate_creq_valid[c];
    assign creq[c][MigratePort] = migrate_creq[c];
    assign migrate_creq_ready[c] = creq_ready[c][MigratePort];

    if (c < NearChans) begin : g_epoch_port
      assign creq_valid[c][EpochPort] = epoch_creq_valid[c];
      assign creq[c][EpochPort] = epoch_creq[c];
      assign epoch_creq_ready[c] = creq_ready[c][EpochPort];
      assign near_axi_req[c] = axi_req[c];
      assign axi_rsp[c] = near_axi_rsp[c];
    end else begin : g_no_epoch_port
      assign creq_valid[c][EpochPort] = 1'b0;
      assign creq[c][EpochPort] = '0;
      assign far_axi_req[c-NearChans] = axi_req[c];
      assign axi_rsp[c] = far_axi_rsp[c-NearChans];
    end

    for (genvar h = 0; h < Hosts; h++) begin : g_host_route
      assign wdb_read_grant[c][h] = ingress_wdb_grant[h][c];
      assign cpl_ready[c][h] = egress_cpl_ready[h][c];
    end

    gx_chan #(
        .CFG(CFG),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t),
        .NEAR(c < NearChans),
        .CHAN(c)
    ) u_chan (
        .clk(clk),
        .rst_n(rst_n),
        .regs(regs),
        .xq_valid(chan_xq_valid[c]),
        .xq(chan_xq[c]),
        .xq_release(chan_xq_release[c]),
        .creq_valid(creq_valid[c]),
        .creq_ready(creq_ready[c]),
        .creq(creq[c]),
        .creq_host_ready(creq_host_ready[c]),
        .cres_valid(cres_valid[c]),
        .cres(cres[c]),
        .slot_view(slot_view),
        .held_done_valid(held_done_valid[c]),
        .held_done_slot(held_done_slot[c]),
        .wdb_read_valid(wdb_read_valid[c]),
        .wdb_read_host(wdb_read_host[c]),
        .wdb_read_index(wdb_read_index[c]),
        .wdb_read_grant(wdb_read_grant[c]),
        .wdb_read_data(ingress_wdb_data),
        .cpl_valid(cpl_valid[c]),
        .cpl(cpl[c]),
        .cpl_ready(cpl_ready[c]),
        .epoch_done(epoch_done[c]),
        .axi_req(axi_req[c]),
        .axi_rsp(axi_rsp[c]),
        .fault_valid(fault_valid[FaultChan+c]),
        .fault(fault[FaultChan+c]),
        .fault_lost(chan_fault_lost[c])
    );
  end

  // Migration engine
  gx_migrate #(
      .CFG(CFG)
  ) u_migrate (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .fatal(fatal),
      .mreq_valid(mreq_valid),
      .mreq_ready(mreq_ready),
      .mreq(mreq),
      .mdone_valid(mdone_valid),
      .mdone(mdone),
      .mop_valid(mop_valid),
      .mop(mop),
      .mop_ready(mop_ready),
      .mev_valid(mev_valid),
      .mev(mev),
      .slot_view(slot_view),
      .creq_valid(migrate_creq_valid),
      .creq_ready(migrate_creq_ready),
      .creq(migrate_creq),
      .cres_valid(cres_valid),
      .cres(cres),
      .held_done_valid(held_done_valid),
      .held_done_slot(held_done_slot),
      .frame_pop_valid(frame_pop_valid),
      .frame_pop_ready(frame_pop_ready),
      .frame_pop(frame_pop),
      .frame_return_valid(frame_return_valid),
      .frame_return(frame_return),
      .dfree_valid(dfree_valid),
      .dfree(dfree),
      .fault_valid(fault_valid[FaultMigrate]),
      .fault(fault[FaultMigrate])
  );

  // Epochs and free frames
  gx_epoch #(
      .CFG(CFG)
  ) u_epoch (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .epoch_current(epoch_current),
      .epoch_add(epoch_add),
      .epoch_done(epoch_done),
      .epoch_advance(epoch_advance),
      .frame_pop_valid(frame_pop_valid),
      .frame_pop_ready(frame_pop_ready),
      .frame_pop(frame_pop),
      .frame_return_valid(frame_return_valid),
      .frame_return(frame_return),
      .dfree_valid(dfree_valid),
      .dfree(dfree),
      .creq_valid(epoch_creq_valid),
      .creq_ready(epoch_creq_ready),
      .creq(epoch_creq),
      .cres_valid(cres_valid[NearChans-1:0]),
      .cres(cres[NearChans-1:0]),
      .init_start(init_start),
      .free_near(free_near),
      .free_far(free_far),
      .dfq_count(dfq_count),
      .fatal_set(fatal_set[Banks]),
      .fault_valid(fault_valid[FaultEpoch]),
      .fault(fault[FaultEpoch]),
      .fault_lost(epoch_fault_lost)
  );

  // Hot-page tracker
  gx_hot_tracker #(
      .CFG(CFG)
  ) u_hot_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .epoch_advance(epoch_advance),
      .touch_valid(touch_valid),
      .touch(touch),
      .cand_read_valid(cand_read_valid),
      .cand_read_host(cand_read_host),
      .cand_read_index(cand_read_index),
      .cand_data_valid(cand_data_valid),
      .cand_data_host(cand_data_host),
      .cand_data_index(cand_data_index),
      .cand_data(cand_data),
      .forget_valid(forget_valid),
      .forget_host(forget_host),
      .forget_page(forget_page),
      .hist(hist),
      .sample_drops(sample_drops)
  );

  // Cold scanner
  gx_cold_scanner #(
      .CFG(CFG)
  ) u_cold_scanner (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .init_done(init_done),
      .scan_valid(scan_valid),
      .scan_ready(scan_ready),
      .scan(scan),
      .scan_done_valid(scan_done_valid),
      .scan_done(scan_done),
      .cold_valid(cold_valid),
      .cold_head(cold_head),
      .cold_take(cold_take)
  );

  // Policy engine
  gx_policy #(
      .CFG(CFG)
  ) u_policy (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .fatal(fatal),
      .init_start(init_start),
      .epoch_advance(epoch_advance),
      .free_near(free_near),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .cpl_valid(cmd_cpl_valid),
      .cpl(cmd_cpl),
      .mreq_valid(mreq_valid),
      .mreq_ready(mreq_ready),
      .mreq(mreq),
      .mdone_valid(mdone_valid),
      .mdone(mdone),
      .host_near_occupancy(host_near_occupancy),
      .host_reservation(host_reservation),
      .host_cap(host_cap),
      .host_budget_left(host_budget_left),
      .cand_read_valid(cand_read_valid),
      .cand_read_host(cand_read_host),
      .cand_read_index(cand_read_index),
      .cand_data_valid(cand_data_valid),
      .cand_data_host(cand_data_host),
      .cand_data_index(cand_data_index),
      .cand_data(cand_data),
      .forget_valid(forget_valid),
      .forget_host(forget_host),
      .forget_page(forget_page),
      .hist(hist),
      .cold_valid(cold_valid),
      .cold_head(cold_head),
      .cold_take(cold_take),
      .host_threshold(host_threshold)
  );

  // Registers, commands, faults and interrupt
  assign fault_lost = {epoch_fault_lost, chan_fault_lost, bank_fault_lost};

  gx_csr #(
      .CFG(CFG),
      .N_FAULT(Faults),
      .N_FATAL(Fatals),
      .N_LOST(Lost)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .regs(regs),
      .fatal(fatal),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .cpl_valid(cmd_cpl_valid),
      .cpl(cmd_cpl),
      .fault_valid(fault_valid),
      .fault(fault),
      .fault_lost(fault_lost),
      .fatal_set(fatal_set),
      .init_start(init_start),
      .init_done(init_done),
      .epoch_current(epoch_current),
      .free_near(free_near),
      .free_far(free_far),
      .dfq_count(dfq_count),
      .host_near_occupancy(host_near_occupancy),
      .host_reservation(host_reservation),
      .host_cap(host_cap),
      .host_budget_left(host_budget_left),
      .hist(hist),
      .host_threshold(host_threshold),
      .sample_drops(sample_drops)
  );

endmodule

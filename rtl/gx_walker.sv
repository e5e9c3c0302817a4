// Remap table walker

module gx_walker
  import gx_pkg::*;
  import gx_remap_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned BANK = 0,
    localparam int unsigned NN = CFG.near_chans
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The unit reads only a few register fields.
    input gx_regs_t regs,
    // verilator lint_on UNUSEDSIGNAL

    // Table fetch of a new miss
    input logic fetch_valid,
    input logic [GX_MSHR_W-1:0] fetch_mshr,
    input logic [GX_TLINE_W-1:0] fetch_tline,
    input logic [GX_HOST_W-1:0] fetch_host,

    // Fetch results
    output logic [NN-1:0] chan_done_valid,
    output logic [NN-1:0][GX_MSHR_W-1:0] chan_done_mshr,
    output logic [NN-1:0] chan_done_error,
    output logic buffer_hit_valid,
    output logic [GX_MSHR_W-1:0] buffer_hit_mshr,
    output logic [GX_WB_W-1:0] buffer_hit_index,
    input logic [CFG.mshrs-1:0][GX_HOST_W-1:0] mshr_owner,
    input logic [CFG.mshrs-1:0][GX_TLINE_W-1:0] mshr_tline,

    // Line data of a fill or relock in the way-select stage, out the next cycle
    input logic data_read_valid,
    input logic data_read_from_buffer,
    input logic [GX_NEAR_W-1:0] data_read_chan,
    // verilator lint_off UNUSEDSIGNAL
    // MSHR numbers are as wide as the largest build.
    input logic [GX_MSHR_W-1:0] data_read_mshr,
    // verilator lint_on UNUSEDSIGNAL
    input logic [GX_WB_W-1:0] data_read_buffer,
    output gx_tline_t data_read,

    // Write-back buffer
    input logic push_valid,
    input logic [GX_TLINE_W-1:0] push_tline,
    input logic [GX_HOST_W-1:0] push_owner,
    input gx_tline_t push_data,
    input logic push_reuse,
    input logic [GX_WB_W-1:0] push_reuse_index,
    input logic buffer_take,
    input logic buffer_return,
    output logic buffer_available,
    input logic buffer_release_valid,
    input logic [GX_WB_W-1:0] buffer_release_index,
    output logic [CFG.writebacks-1:0] buffer_newest,
    output logic [CFG.writebacks-1:0] buffer_error,
    output logic [CFG.writebacks-1:0] buffer_reusable,

    // Relocks
    input logic address_install,
    input logic [GX_SET_W-1:0] address_install_set,
    input logic read_install,
    input logic [GX_SET_W-1:0] read_install_set,
    input logic select_install,
    input logic [GX_SET_W-1:0] select_install_set,
    output logic relock_valid,
    output gx_rop_t relock_op,
    input logic relock_grant,
    input logic relock_done,
    input logic relock_bounce,
    input logic [GX_WB_W-1:0] relock_index,

    // Table traffic on the near channels
    output logic [NN-1:0] creq_valid,
    input logic [NN-1:0] creq_ready,
    output gx_creq_t [NN-1:0] creq,
    input logic [NN-1:0][CFG.hosts-1:0] creq_host_ready,
    input logic [NN-1:0] cres_valid,
    input gx_cres_t [NN-1:0] cres,

    // Fills that found every way of their set locked
    input logic locked_fault_valid,
    input logic [GX_TLINE_W-1:0] locked_fault_tline,
    input logic [GX_HOST_W-1:0] locked_fault_host,

    // Errors, and faults dropped by a full queue
    output logic fault_valid,
    output gx_fault_t fault,
    output logic [NN:0] fault_lost,
    output logic fatal_set,

    // Table init
    input  logic init_start,
    output logic init_done
);

  localparam int unsigned SET_W = $clog2(CFG.sets);
  localparam int unsigned CHAN_SHIFT = (NN == 2) ? 1 : 0;
  localparam int unsigned INDEX_W = GX_SOURCE_W - 2 - GX_BANK_W;
  localparam int unsigned FAULT_DEPTH = 2;

  // An init write carries the low bits of its step in the source index,
  // above every buffer index
  localparam int unsigned INIT_TAG_W = INDEX_W - 1;

  localparam int unsigned MSHRS = CFG.mshrs;
  localparam int unsigned MSHR_INDEX_W = (MSHRS > 1) ? $clog2(MSHRS) : 1;

  typedef struct packed {
    logic [GX_TLINE_W-1:0] tline;
    logic [GX_HOST_W-1:0]  host;
  } fetch_t;

  logic fetch_push;
  logic [MSHRS-1:0] fetch_pending;
  logic [MSHRS-1:0][GX_NEAR_W-1:0] fetch_chan;
  fetch_t [MSHRS-1:0] fetch_entry;
  logic [MSHRS-1:0] fetch_accept;
  logic [NN-1:0][MSHRS-1:0] fetch_eligible;
  logic [NN-1:0][MSHRS-1:0] fetch_grant;
  logic [NN-1:0][MSHR_INDEX_W-1:0] fetch_grant_index;
  logic [NN-1:0] fetch_pick_valid;
  fetch_t [NN-1:0] fetch_pick;
  logic [NN-1:0] read_shown;
  logic [NN-1:0][MSHR_INDEX_W-1:0] read_shown_mshr;
  logic [NN-1:0] read_blocked;
  logic lookup_hit;
  logic [GX_WB_W-1:0] lookup_index;

  gx_tline_t [NN-1:0] fill_read_data;
  gx_tline_t buffer_read_data;
  logic data_from_buffer_q;
  logic [GX_NEAR_W-1:0] data_chan_q;

  logic issue_valid;
  logic [GX_WB_W-1:0] issue_index;
  logic [GX_TLINE_W-1:0] issue_tline;
  logic issue_start;
  logic issue_loading;
  logic [GX_NEAR_W-1:0] issue_chan_q;
  logic [GX_WB_W-1:0] issue_index_q;
  logic [GX_TLINE_W-1:0] issue_tline_q;
  logic [GX_NEAR_W-1:0] issue_chan;
  logic issue_chan_ready;
  logic [NN-1:0] prefer_write;

  logic [NN-1:0] slot_free;
  logic [NN-1:0] load_fetch;
  logic [NN-1:0] load_init;
  gx_creq_t [NN-1:0] creq_next;

  logic [NN-1:0] response_valid;
  logic [NN-1:0][GX_WB_W-1:0] response_index;
  logic [NN-1:0] response_error;
  logic [NN-1:0] init_response;
  logic [NN-1:0] init_error;

  logic [CFG.writebacks-1:0][GX_TLINE_W-1:0] buffer_tline;
  logic [CFG.writebacks-1:0][GX_HOST_W-1:0] buffer_owner;
  logic buffer_relock_valid;
  logic [GX_WB_W-1:0] buffer_relock_index;
  logic [GX_TLINE_W-1:0] buffer_relock_tline;
  logic [GX_HOST_W-1:0] buffer_relock_owner;
  logic [GX_SET_W-1:0] relock_set;

  logic init_active;
  logic [GX_TLINE_W-1:0] init_line;
  logic init_line_valid;
  logic init_issue;
  logic [NN-1:0] init_chan_match;
  logic init_step_free;
  logic [INIT_TAG_W-1:0] init_tag;
  logic [NN-1:0][INIT_TAG_W-1:0] init_response_tag;
  logic [NN-1:0][GX_TLINE_W-1:0] init_fault_line;

  logic [NN-1:0] fault_push;
  logic [NN-1:0] fault_push_ready;
  gx_fault_t [NN-1:0] fault_next;
  logic [NN-1:0] fault_head_valid;
  logic [NN-1:0] fault_pop;
  gx_fault_t [NN-1:0] fault_head;
  logic fault_turn;
  gx_fault_t locked_fault;
  logic locked_fault_ready;
  logic locked_head_valid;
  logic locked_pop;
  gx_fault_t locked_head;

  // Channel and channel line address of a table line
  function automatic logic [GX_NEAR_W-1:0] table_chan(logic line_low);
    return (NN == 2) ? line_low : 1'b0;
  endfunction

  function automatic logic [GX_CADDR_W-1:0] table_caddr(logic [GX_TLINE_W-1:0] line,
                                                        logic [GX_CPAGE_W-1:0] base);
    return {base, GX_LINE_W'(0)} + GX_CADDR_W'(line >> CHAN_SHIFT);
  endfunction

  // Look the fetched line up in the write-back buffer
  // The line cannot enter the buffer while its MSHR waits, because it is
  // not cached then, so a single check when the miss is made is enough.
  assign fetch_push = fetch_valid && !lookup_hit;
  assign buffer_hit_valid = lookup_hit;
  assign buffer_hit_mshr = fetch_mshr;
  assign buffer_hit_index = lookup_index;

  // Table reads waiting, one flag and channel per MSHR
  // A read stays pending until the class accepts it. A read refused because
  // its host's class queue is full can be replaced in the channel register by
  // the read of another host, so one host's full queue never holds back the
  // reads of the others.
  always_comb begin
    fetch_accept = '0;
    for (int chan = 0; chan < NN; chan++) begin
      if (read_shown[chan] && creq_ready[chan]) begin
        fetch_accept[read_shown_mshr[chan]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pending <= '0;
      fetch_chan    <= '0;
      fetch_entry   <= '0;
    end else begin
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (fetch_push && fetch_mshr[MSHR_INDEX_W-1:0] == MSHR_INDEX_W'(mshr)) begin
          fetch_pending[mshr] <= 1'b1;
          fetch_chan[mshr]    <= table_chan(fetch_tline[0]);
          fetch_entry[mshr]   <= '{tline: fetch_tline, host: fetch_host};
        end else if (fetch_accept[mshr]) begin
          fetch_pending[mshr] <= 1'b0;
        end
      end
    end
  end

  // Find the reads whose host has class queue room
  // The read in the channel register is left out, so it is never loaded
  // twice.
  always_comb begin
    for (int chan = 0; chan < NN; chan++) begin
      read_shown[chan] = creq_valid[chan] && creq[chan].kind == GX_CLS_TABLE_READ;
      read_shown_mshr[chan] = creq[chan].source[MSHR_INDEX_W-1:0];
      read_blocked[chan] = read_shown[chan] && !creq_ready[chan]
          && !creq_host_ready[chan][creq[chan].charge_host[gx_log2(CFG.hosts)-1:0]];
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        fetch_eligible[chan][mshr] = fetch_pending[mshr] &&
            fetch_chan[mshr] == GX_NEAR_W'(chan) &&
            creq_host_ready[chan][fetch_entry[mshr].host[gx_log2(CFG.hosts)-1:0]] &&
            !(read_shown[chan] && read_shown_mshr[chan] == MSHR_INDEX_W'(mshr));
      end
    end
  end

  for (genvar chan = 0; chan < NN; chan++) begin : g_fetch
    gx_rr_arb #(
        .N(MSHRS)
    ) u_fetch_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(fetch_eligible[chan]),
        .advance(load_fetch[chan]),
        .grant(fetch_grant[chan]),
        .grant_index(fetch_grant_index[chan]),
        .grant_valid(fetch_pick_valid[chan])
    );

    always_comb begin
      fetch_pick[chan] = '0;
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        fetch_pick[chan] |= fetch_grant[chan][mshr] ? fetch_entry[mshr] : '0;
      end
    end

    // Table read data, one line per MSHR
    gx_ram_1r1w #(
        .WIDTH($bits(gx_tline_t)),
        .DEPTH(CFG.mshrs),
        .WRITE_EN_W(1)
    ) u_fill_ram (
        .clk(clk),
        .read_enable(data_read_valid && !data_read_from_buffer && data_read_chan == GX_NEAR_W'(chan)),
        .read_address(data_read_mshr[$clog2(CFG.mshrs)-1:0]),
        .read_data(fill_read_data[chan]),
        .write_enable(chan_done_valid[chan] && !chan_done_error[chan]),
        .write_address(chan_done_mshr[chan][$clog2(CFG.mshrs)-1:0]),
        .write_data(cres[chan].data)
    );
  end

  // Write-back buffer
  gx_wb_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_tline(push_tline),
      .push_owner(push_owner),
      .push_data(push_data),
      .push_reuse(push_reuse),
      .push_reuse_index(push_reuse_index),
      .take(buffer_take),
      .give(buffer_return),
      .available(buffer_available),
      .lookup_valid(fetch_valid),
      .lookup_tline(fetch_tline),
      .lookup_hit(lookup_hit),
      .lookup_index(lookup_index),
      .release_valid(buffer_release_valid),
      .release_index(buffer_release_index),
      .data_read_valid(data_read_valid && data_read_from_buffer),
      .data_read_index(data_read_buffer),
      .read_data(buffer_read_data),
      .issue_valid(issue_valid),
      .issue_index(issue_index),
      .issue_tline(issue_tline),
      .issue_start(issue_start),
      .response_valid(response_valid),
      .response_index(response_index),
      .response_error(response_error),
      .relock_valid(buffer_relock_valid),
      .relock_index(buffer_relock_index),
      .relock_tline(buffer_relock_tline),
      .relock_owner(buffer_relock_owner),
      .relock_grant(relock_grant),
      .relock_done(relock_done),
      .relock_bounce(relock_bounce),
      .relock_done_index(relock_index),
      .newest(buffer_newest),
      .failed(buffer_error),
      .reusable(buffer_reusable),
      .entry_tline(buffer_tline),
      .entry_owner(buffer_owner)
  );

  // Select the fill or relock data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_from_buffer_q <= 1'b0;
      data_chan_q <= '0;
    end else if (data_read_valid) begin
      data_from_buffer_q <= data_read_from_buffer;
      data_chan_q <= data_read_chan;
    end
  end

  always_comb begin
    data_read = buffer_read_data;
    for (int chan = 0; chan < NN; chan++) begin
      if (!data_from_buffer_q && data_chan_q == GX_NEAR_W'(chan)) begin
        data_read = fill_read_data[chan];
      end
    end
  end

  // Offer a relock when its set has no install in flight
  // A relock writes its victim back through its own entry, so it never waits
  // for a free one. Only relocks can free a buffer that is full of failed
  // write-backs.
  assign relock_set = tline_set(buffer_relock_tline, SET_W);
  assign relock_valid = buffer_relock_valid
      && !(address_install && address_install_set == relock_set)
      && !(read_install && read_install_set == relock_set)
      && !(select_install && select_install_set == relock_set);

  always_comb begin
    relock_op = '0;
    relock_op.kind = GX_ROP_RELOCK;
    relock_op.source = GX_RSRC_NEW;
    relock_op.host = buffer_relock_owner;
    relock_op.page = {buffer_relock_tline, GX_SLOT_IN_TLINE_W'(0)};
    relock_op.from_buffer = 1'b1;
    relock_op.buffer = buffer_relock_index;
    relock_op.reuse_buffer = 1'b1;
  end

  // Table init walk
  assign init_issue = (load_init != '0);

  always_comb begin
    for (int chan = 0; chan < NN; chan++) begin
      init_response_tag[chan] = cres[chan].source[INIT_TAG_W-1:0];
    end
  end

  gx_walker_init #(
      .CFG (CFG),
      .BANK(BANK)
  ) u_init (
      .clk(clk),
      .rst_n(rst_n),
      .pool_pages(regs.pool_pages),
      .init_start(init_start),
      .init_active(init_active),
      .init_done(init_done),
      .init_line(init_line),
      .init_line_valid(init_line_valid),
      .init_tag(init_tag),
      .init_step_free(init_step_free),
      .init_issue(init_issue),
      .init_response(init_response),
      .response_tag(init_response_tag),
      .init_fault_line(init_fault_line)
  );

  always_comb begin
    for (int chan = 0; chan < NN; chan++) begin
      init_chan_match[chan] = table_chan(init_line[0]) == GX_NEAR_W'(chan);
    end
  end

  // Issue of table traffic, one request per near channel
  // A write-back reads its data from the buffer RAM one cycle before it
  // loads the channel register, so the register is kept free for it. Reads
  // and writes alternate when both wait.
  assign issue_chan = table_chan(issue_tline[0]);

  always_comb begin
    issue_chan_ready = 1'b0;
    for (int chan = 0; chan < NN; chan++) begin
      if (issue_chan == GX_NEAR_W'(chan)) begin
        issue_chan_ready = !creq_valid[chan] && (prefer_write[chan] || !fetch_pick_valid[chan]);
      end
    end
  end

  assign issue_start = issue_valid && !data_read_valid && !init_active && !issue_loading
      && issue_chan_ready;

  always_comb begin
    for (int chan = 0; chan < NN; chan++) begin
      slot_free[chan] = !creq_valid[chan] || creq_ready[chan];
      load_init[chan] = init_active && init_line_valid && init_step_free && init_chan_match[chan]
          && slot_free[chan];
      load_fetch[chan] = !init_active && fetch_pick_valid[chan]
          && (slot_free[chan] || read_blocked[chan])
          && !(issue_valid && prefer_write[chan] && issue_chan == GX_NEAR_W'(chan))
          && !(issue_start && issue_chan == GX_NEAR_W'(chan))
          && !(issue_loading && issue_chan_q == GX_NEAR_W'(chan));

      creq_next[chan] = '0;
      creq_next[chan].unit = GX_SRC_WALKER;
      creq_next[chan].charge_valid = 1'b0;
      if (issue_loading && issue_chan_q == GX_NEAR_W'(chan)) begin
        creq_next[chan].kind   = GX_CLS_TABLE_WRITE;
        creq_next[chan].caddr  = table_caddr(issue_tline_q, regs.table_base);
        creq_next[chan].source = {GX_BANK_W'(BANK), INDEX_W'(issue_index_q)};
        creq_next[chan].data   = buffer_read_data;
      end else if (load_init[chan]) begin
        creq_next[chan].kind   = GX_CLS_TABLE_WRITE;
        creq_next[chan].caddr  = table_caddr(init_line, regs.table_base);
        creq_next[chan].source = {GX_BANK_W'(BANK), 1'b1, init_tag};
        for (int slot = 0; slot < GX_ENTRIES_PER_TLINE; slot++) begin
          creq_next[chan].data[32*slot+:32] = {
            1'b0, 1'b0, GX_TIER_FAR, init_line, GX_SLOT_IN_TLINE_W'(slot)
          };
        end
      end else begin
        creq_next[chan].kind = GX_CLS_TABLE_READ;
        creq_next[chan].caddr = table_caddr(fetch_pick[chan].tline, regs.table_base);
        creq_next[chan].source = {GX_BANK_W'(BANK), INDEX_W'(fetch_grant_index[chan])};
        creq_next[chan].charge_valid = 1'b1;
        creq_next[chan].charge_host = fetch_pick[chan].host;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      creq_valid <= '0;
      creq <= '0;
      issue_loading <= 1'b0;
      issue_chan_q <= '0;
      issue_index_q <= '0;
      issue_tline_q <= '0;
      prefer_write <= '0;
    end else begin
      issue_loading <= issue_start;
      if (issue_start) begin
        issue_chan_q  <= issue_chan;
        issue_index_q <= issue_index;
        issue_tline_q <= issue_tline;
      end
      for (int chan = 0; chan < NN; chan++) begin
        if ((issue_loading && issue_chan_q == GX_NEAR_W'(chan)) || load_init[chan]
            || load_fetch[chan]) begin
          creq_valid[chan] <= 1'b1;
          creq[chan] <= creq_next[chan];
        end else if (creq_ready[chan]) begin
          creq_valid[chan] <= 1'b0;
        end
        if (issue_start && issue_chan == GX_NEAR_W'(chan)) begin
          prefer_write[chan] <= 1'b0;
        end else if (load_fetch[chan] && issue_valid && issue_chan == GX_NEAR_W'(chan)) begin
          prefer_write[chan] <= 1'b1;
        end
      end
    end
  end

  // Table responses of this bank
  always_comb begin
    for (int chan = 0; chan < NN; chan++) begin
      logic mine;
      logic [INDEX_W-1:0] index;
      mine = cres_valid[chan] && cres[chan].unit == GX_SRC_WALKER
          && cres[chan].source[GX_SOURCE_W-3-:GX_BANK_W] == GX_BANK_W'(BANK);
      index = cres[chan].source[INDEX_W-1:0];
      chan_done_valid[chan] = mine && cres[chan].kind == GX_CLS_TABLE_READ;
      chan_done_mshr[chan] = GX_MSHR_W'(index);
      chan_done_error[chan] = cres[chan].status != GX_CRES_OKAY;
      response_valid[chan] = mine && cres[chan].kind == GX_CLS_TABLE_WRITE && !index[INDEX_W-1];
      response_index[chan] = GX_WB_W'(index);
      response_error[chan] = cres[chan].status != GX_CRES_OKAY;
      init_response[chan] = mine && cres[chan].kind == GX_CLS_TABLE_WRITE && index[INDEX_W-1];
      init_error[chan] = init_response[chan] && cres[chan].status != GX_CRES_OKAY;

      fault_push[chan] = (chan_done_valid[chan] || response_valid[chan] || init_response[chan])
          && cres[chan].status != GX_CRES_OKAY;
      fault_next[chan] = '0;
      if (chan_done_valid[chan]) begin
        fault_next[chan].code = GX_FAULT_TABLE_READ;
        for (int mshr = 0; mshr < CFG.mshrs; mshr++) begin
          if (index == INDEX_W'(mshr)) begin
            fault_next[chan].host = mshr_owner[mshr];
            fault_next[chan].info = {
              table_caddr(mshr_tline[mshr], regs.table_base), GX_LINE_OFFSET_W'(0)
            };
          end
        end
      end else if (response_valid[chan]) begin
        fault_next[chan].code = GX_FAULT_TABLE_WRITE;
        for (int entry = 0; entry < CFG.writebacks; entry++) begin
          if (index == INDEX_W'(entry)) begin
            fault_next[chan].host = buffer_owner[entry];
            fault_next[chan].info = {
              table_caddr(buffer_tline[entry], regs.table_base), GX_LINE_OFFSET_W'(0)
            };
          end
        end
      end else begin
        fault_next[chan].code = GX_FAULT_TABLE_WRITE;
        fault_next[chan].info = {
          table_caddr(init_fault_line[chan], regs.table_base), GX_LINE_OFFSET_W'(0)
        };
      end
    end
  end

  // Write failures are fatal
  assign fatal_set = ((response_valid & response_error) != '0) || (init_error != '0);

  // Faults, a small queue per channel
  // A fault that finds its queue full is dropped and reported as lost. That
  // takes table errors on both near channels in nearly every cycle for
  // several cycles.
  for (genvar chan = 0; chan < NN; chan++) begin : g_fault
    gx_fifo #(
        .T(gx_fault_t),
        .DEPTH(FAULT_DEPTH)
    ) u_fault_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(fault_push[chan] && fault_push_ready[chan]),
        .push_ready(fault_push_ready[chan]),
        .push_data(fault_next[chan]),
        .pop_valid(fault_head_valid[chan]),
        .pop_ready(fault_pop[chan]),
        .pop_data(fault_head[chan]),
        // verilator lint_off PINCONNECTEMPTY
        .count()
        // verilator lint_on PINCONNECTEMPTY
    );
  end

  // Faults of fills whose set is locked, after those of the channels
  always_comb begin
    locked_fault = '0;
    locked_fault.code = GX_FAULT_TABLE_READ;
    locked_fault.host = locked_fault_host;
    locked_fault.info = {table_caddr(locked_fault_tline, regs.table_base), GX_LINE_OFFSET_W'(0)};
  end

  gx_fifo #(
      .T(gx_fault_t),
      .DEPTH(FAULT_DEPTH)
  ) u_locked_fault_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(locked_fault_valid && locked_fault_ready),
      .push_ready(locked_fault_ready),
      .push_data(locked_fault),
      .pop_valid(locked_head_valid),
      .pop_ready(locked_pop),
      .pop_data(locked_head),
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Report the faults dropped by the queues
  assign fault_lost = {locked_fault_valid && !locked_fault_ready, fault_push & ~fault_push_ready};

  always_comb begin
    locked_pop = 1'b0;
    fault_pop = '0;
    fault_valid = 1'b0;
    fault = '0;
    for (int chan = 0; chan < NN; chan++) begin
      if (!fault_valid && fault_head_valid[chan] && (NN == 1 || fault_turn == chan[0])) begin
        fault_valid = 1'b1;
        fault = fault_head[chan];
        fault_pop[chan] = 1'b1;
      end
    end
    for (int chan = 0; chan < NN; chan++) begin
      if (!fault_valid && fault_head_valid[chan]) begin
        fault_valid = 1'b1;
        fault = fault_head[chan];
        fault_pop[chan] = 1'b1;
      end
    end
    if (!fault_valid && locked_head_valid) begin
      fault_valid = 1'b1;
      fault = locked_head;
      locked_pop = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_turn <= 1'b0;
    end else if (fault_valid) begin
      fault_turn <= !fault_turn;
    end
  end

`ifndef SYNTHESIS
  a_fetch_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_push |-> !fetch_pending[fetch_mshr[MSHR_INDEX_W-1:0]]);

  a_fetch_mshr_range :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_push |-> int'(fetch_mshr) < MSHRS);

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_fetch_checks
    a_fetch_chan_of_line :
    assert property (@(posedge clk) disable iff (!rst_n)
      fetch_pending[mshr] |-> fetch_chan[mshr] == table_chan(
        fetch_entry[mshr].tline[0]
    ));
  end

  for (genvar chan = 0; chan < NN; chan++) begin : g_creq_checks
    a_creq_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      creq_valid[chan] && !creq_ready[chan] && !read_blocked[chan] |=> creq_valid[chan] && $stable(
        creq[chan]
    ));

    a_creq_replace_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_blocked[chan] |=> creq_valid[chan] && creq[chan].kind == GX_CLS_TABLE_READ);

    a_read_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_shown[chan] |-> fetch_pending[read_shown_mshr[chan]]);

    a_read_host_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      load_fetch[chan] |-> creq_host_ready[chan][fetch_pick[chan].host[gx_log2(
        CFG.hosts
    )-1:0]]);

    a_blocked_read_yields :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_blocked[chan] && fetch_pick_valid[chan] && !init_active && !issue_valid
          && !issue_loading |=> read_shown[chan] && !$stable(
        read_shown_mshr[chan]
    ));
  end

  a_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {issue_loading && issue_chan_q == '0, load_init[0], load_fetch[0]}
  ));

  a_init_one_line :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(load_init));

  a_init_idle :
  assert property (@(posedge clk) disable iff (!rst_n) init_start |-> !fetch_valid && !push_valid);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {creq_valid, cres_valid, init_start, fetch_valid, push_valid}
  ));
`endif

endmodule

// Front-end unit test environment

module tb_frontend_env
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned HOST = 0,
    parameter int unsigned SEED = 1,
    parameter int unsigned RANDOM_CYCLES = 20000,
    parameter string NAME = "large"
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int unsigned NC = CFG.near_chans + CFG.far_chans;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned EXTENTS = CFG.extents;
  localparam int unsigned DEPTH = CFG.ingress_depth;
  localparam int unsigned WDB_LIMIT = CFG.wdb_entries;
  localparam int unsigned ENTRIES = CFG.rsp_entries;
  localparam int unsigned HOST_CREDIT_MAX = 40;
  localparam int unsigned HISTORY = 8;

  // Design under test
  logic rst_n;
  gx_regs_t regs;

  gx_host_req_t req;
  logic req_valid;
  logic req_credit;
  logic flush_req;
  logic flush_done;

  logic ireq_valid;
  logic ireq_ready;
  gx_ireq_t ireq;

  logic [NC-1:0] wdb_read_valid;
  logic [NC-1:0][GX_WDB_W-1:0] wdb_read_index;
  logic [NC-1:0] wdb_read_grant;
  gx_wdata_t wdb_read_data;

  logic tag_release_valid;
  logic [GX_TAG_W-1:0] tag_release_tag;
  logic rsp_entry_release;

  logic [BANKS-1:0] dreq_valid;
  logic [BANKS-1:0] dreq_ready;
  gx_dreq_t dreq;
  logic derr_valid;
  gx_derr_t derr;

  logic rsp_valid;
  gx_host_rsp_t rsp;
  logic rsp_credit;

  logic [NC-1:0] cpl_valid;
  gx_cpl_t [NC-1:0] cpl;
  logic [NC-1:0] cpl_ready;

  logic [BANKS-1:0] terr_valid;
  logic [BANKS-1:0] terr_ready;
  gx_derr_t [BANKS-1:0] terr;

  logic ingress_fault_valid;
  gx_fault_t ingress_fault;
  logic decode_fault_valid;
  gx_fault_t decode_fault;
  logic egress_fault_valid;
  gx_fault_t egress_fault;

  gx_host_ingress #(
      .CFG (CFG),
      .HOST(HOST)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .req(req),
      .req_valid(req_valid),
      .req_credit(req_credit),
      .flush_req(flush_req),
      .flush_done(flush_done),
      .ireq_valid(ireq_valid),
      .ireq_ready(ireq_ready),
      .ireq(ireq),
      .wdb_read_valid(wdb_read_valid),
      .wdb_read_index(wdb_read_index),
      .wdb_read_grant(wdb_read_grant),
      .wdb_read_data(wdb_read_data),
      .tag_release_valid(tag_release_valid),
      .tag_release_tag(tag_release_tag),
      .fault_valid(ingress_fault_valid),
      .fault(ingress_fault)
  );

  gx_decode #(
      .CFG (CFG),
      .HOST(HOST)
  ) u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .ireq_valid(ireq_valid),
      .ireq_ready(ireq_ready),
      .ireq(ireq),
      .dreq_valid(dreq_valid),
      .dreq_ready(dreq_ready),
      .dreq(dreq),
      .rsp_entry_release(rsp_entry_release),
      .derr_valid(derr_valid),
      .derr(derr),
      .fault_valid(decode_fault_valid),
      .fault(decode_fault)
  );

  gx_host_egress #(
      .CFG (CFG),
      .HOST(HOST)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .rsp_valid(rsp_valid),
      .rsp(rsp),
      .rsp_credit(rsp_credit),
      .flush_req(flush_req),
      .cpl_valid(cpl_valid),
      .cpl(cpl),
      .cpl_ready(cpl_ready),
      .derr_valid(derr_valid),
      .derr(derr),
      .terr_valid(terr_valid),
      .terr_ready(terr_ready),
      .terr(terr),
      .tag_release_valid(tag_release_valid),
      .tag_release_tag(tag_release_tag),
      .rsp_entry_release(rsp_entry_release),
      .fault_valid(egress_fault_valid),
      .fault(egress_fault)
  );

  // Check bookkeeping
  int cycle;
  int checks;
  int errors;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 30) begin
        $display("[%s] ERROR cycle %0d: %s", NAME, cycle, what);
      end
    end
  endfunction

  function automatic logic [511:0] random_line();
    logic [511:0] value;
    for (int i = 0; i < 16; i++) begin
      value[32*i+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Extent model
  typedef struct {
    longint base;
    longint count;
    longint pool_page;
  } extent_model_t;

  extent_model_t extent_model[GX_MAX_EXTENTS];
  longint pool_base;
  longint pool_pages;

  function automatic void program_regs(int unsigned timeout);
    regs = '0;
    for (int h = 0; h < GX_MAX_HOSTS; h++) begin
      if (h != HOST) begin
        regs.host[h].pool_base  = GX_POOL_PAGE_W'($urandom);
        regs.host[h].pool_pages = (GX_POOL_PAGE_W + 1)'($urandom);
        for (int k = 0; k < GX_MAX_EXTENTS; k++) begin
          regs.host[h].extent[k].base_page  = GX_HPAGE_W'({$urandom, $urandom});
          regs.host[h].extent[k].page_count = (GX_POOL_PAGE_W + 1)'($urandom);
          regs.host[h].extent[k].pool_page  = GX_POOL_PAGE_W'($urandom);
        end
      end
    end
    regs.host[HOST].pool_base  = GX_POOL_PAGE_W'(pool_base);
    regs.host[HOST].pool_pages = (GX_POOL_PAGE_W + 1)'(pool_pages);
    for (int k = 0; k < GX_MAX_EXTENTS; k++) begin
      regs.host[HOST].extent[k].base_page  = GX_HPAGE_W'(extent_model[k].base);
      regs.host[HOST].extent[k].page_count = (GX_POOL_PAGE_W + 1)'(extent_model[k].count);
      regs.host[HOST].extent[k].pool_page  = GX_POOL_PAGE_W'(extent_model[k].pool_page);
    end
    regs.credit_timeout = timeout;
  endfunction

  // Translate as the specification says. The lowest extent that covers the
  // page decides, then the pool page must lie in the pool range.
  function automatic bit translate(longint page, output longint pool);
    longint pool_end;
    pool_end = pool_base + pool_pages;
    if (pool_end > (64'd1 << GX_POOL_PAGE_W)) begin
      pool_end = 64'd1 << GX_POOL_PAGE_W;
    end
    pool = 0;
    for (int k = 0; k < EXTENTS; k++) begin
      if (extent_model[k].count != 0 && page >= extent_model[k].base &&
          page < extent_model[k].base + extent_model[k].count) begin
        pool = extent_model[k].pool_page + (page - extent_model[k].base);
        return pool >= pool_base && pool < pool_end;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned bank_of(longint pool);
    longint table_line;
    if (BANKS == 1) begin
      return 0;
    end
    table_line = pool >> 4;
    return int'((table_line & 3) ^ ((table_line >> 2) & 3) ^ ((table_line >> 4) & 3));
  endfunction

  // Draw an HPA page, mostly at the interesting edges
  function automatic longint draw_page();
    longint page;
    page = draw_edge();
    return page & ((64'd1 << GX_HPAGE_W) - 1);
  endfunction

  function automatic longint draw_edge();
    int unsigned k;
    longint base;
    longint limit;
    longint top;
    k = $urandom % EXTENTS;
    base = extent_model[k].base;
    limit = base + extent_model[k].count;
    top = 64'd1 << GX_HPAGE_W;
    case ($urandom % 24)
      0:  return (base == 0) ? base : base - 1;
      1:  return base;
      2:  return base + 1;
      3:  return limit - 2;
      4:  return limit - 1;
      5:  return (limit >= top) ? top - 1 : limit;
      6:  return base + (pool_base - extent_model[k].pool_page) - 1;
      7:  return base + (pool_base - extent_model[k].pool_page);
      8:  return base + (pool_base + pool_pages - extent_model[k].pool_page) - 1;
      9:  return base + (pool_base + pool_pages - extent_model[k].pool_page);
      10: return {$urandom, $urandom} & (top - 1);
      default: begin
        if (extent_model[k].count == 0) begin
          return base;
        end
        return base + ({$urandom, $urandom} % extent_model[k].count);
      end
    endcase
  endfunction

  // Per-tag model
  typedef struct {
    bit outstanding;
    bit passed_ingress;
    bit passed_decoder;
    bit done;
    int done_cycle;
    gx_op_e op;
    logic [GX_HLINE_W-1:0] line;
    logic [511:0] data;
    logic [63:0] strb;
    bit firewall;
    longint pool;
    int halves;
    bit mem_error;
    bit pair;
    logic [511:0] read_data;
  } tag_model_t;

  tag_model_t tags[GX_TAGS];

  function automatic tag_model_t empty_tag();
    tag_model_t record;
    record.outstanding = 0;
    record.passed_ingress = 0;
    record.passed_decoder = 0;
    record.done = 0;
    record.done_cycle = 0;
    record.op = GX_OP_READ;
    record.line = '0;
    record.data = '0;
    record.strb = '0;
    record.firewall = 0;
    record.pool = 0;
    record.halves = 0;
    record.mem_error = 0;
    record.pair = 0;
    record.read_data = '0;
    return record;
  endfunction
  int outstanding;
  int reads_past_decoder;
  int writes_past_ingress;

  // Host state
  int host_req_credits;
  int host_rsp_credits;
  int host_rsp_given_total;
  bit flush_history[HISTORY];
  int reset_release_cycle;

  // Expected faults from the ingress and the decoder, in order
  gx_fault_t ingress_expect[$];
  int ingress_expect_cycle[$];
  gx_fault_t decode_expect[$];

  // Channel and bank models
  typedef struct {
    bit valid;
    int tag;
    bit is_write;
    bit pair;
    int wdb_index;
    int ready_cycle;
    bit data_read;
    bit error;
    bit late;
  } job_t;

  job_t jobs[NC][GX_TAGS];
  int read_job[NC];
  bit read_wait_data[NC];
  int read_wait_cycles[NC];
  int present_job[NC];
  logic [511:0] present_data[NC];
  bit cpl_ready_before[NC];

  int terr_queue[BANKS][$];
  int terr_ready_cycle[BANKS][$];

  // Knobs
  int unsigned p_send;
  int unsigned p_write;
  int unsigned p_no_credit;
  int unsigned p_busy_tag;
  int unsigned p_rsp_credit;
  int unsigned p_dreq_ready;
  int unsigned p_terr;
  int unsigned p_pair;
  int unsigned p_mem_error;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned pair_skew;
  bit withhold_credits;
  bit flush_want;
  int unsigned stall_timeout;

  // Stall model
  int waiting_since;
  bit stall_seen;
  int stall_faults;

  // Scenario counts
  int seen_accept;
  int seen_hit;
  int seen_firewall;
  int seen_tag_busy;
  int seen_no_credit;
  int seen_flushing;
  int seen_ignored;
  int seen_pair_merged;
  int seen_pair_error;
  int seen_wdb_read;
  int seen_terr;
  int seen_host_mem;
  int seen_flush_drop;
  int seen_read_data;

  // Latency probe
  int last_cpl_cycle[GX_TAGS];
  bit last_cpl_error[GX_TAGS];
  int worst_latency;
  int worst_error_latency;
  bit measure_latency;

  // Reset the models
  function automatic void model_reset();
    for (int t = 0; t < GX_TAGS; t++) begin
      tags[t] = empty_tag();
      last_cpl_cycle[t] = 0;
      last_cpl_error[t] = 0;
    end
    outstanding = 0;
    reads_past_decoder = 0;
    writes_past_ingress = 0;
    host_req_credits = 0;
    host_rsp_credits = 0;
    for (int i = 0; i < HISTORY; i++) begin
      flush_history[i] = 0;
    end
    ingress_expect.delete();
    ingress_expect_cycle.delete();
    decode_expect.delete();
    for (int c = 0; c < NC; c++) begin
      for (int j = 0; j < GX_TAGS; j++) begin
        jobs[c][j].valid = 0;
      end
      read_job[c] = -1;
      read_wait_data[c] = 0;
      read_wait_cycles[c] = 0;
      present_job[c] = -1;
    end
    for (int b = 0; b < BANKS; b++) begin
      terr_queue[b].delete();
      terr_ready_cycle[b].delete();
    end
    waiting_since = -1;
    stall_seen = 0;
  endfunction

  // Drive quiet inputs
  function automatic void drive_idle();
    req_valid = 0;
    req = '0;
    rsp_credit = 0;
    dreq_ready = '0;
    terr_valid = '0;
    terr = '0;
    cpl_valid = '0;
    cpl = '0;
    wdb_read_valid = '0;
    wdb_read_index = '0;
  endfunction

  // Check the outputs while reset holds
  function automatic void check_reset_outputs();
    check(!req_credit && !rsp_valid && !flush_done, "credit, response or flush_done in reset");
    check(cpl_ready == '0 && terr_ready == '0 && wdb_read_grant == '0, "ready or grant in reset");
    check(dreq_valid == '0 && !derr_valid && !ireq_ready, "decoder active in reset");
    check(!ingress_fault_valid && !decode_fault_valid && !egress_fault_valid, "fault in reset");
  endfunction

  // Find a job slot of a channel
  function automatic int free_job(int c);
    for (int j = 0; j < GX_TAGS; j++) begin
      if (!jobs[c][j].valid) begin
        return j;
      end
    end
    return -1;
  endfunction

  function automatic void add_job(int c, int tag, bit is_write, bit pair, bit late, int wdb_index,
                                  int delay);
    int j;
    j = free_job(c);
    check(j >= 0, "channel job table full");
    if (j < 0) begin
      return;
    end
    jobs[c][j] = '{
        valid: 1,
        tag: tag,
        is_write: is_write,
        pair: pair,
        wdb_index: wdb_index,
        ready_cycle: cycle + delay,
        data_read: !is_write,
        error: chance(p_mem_error),
        late: late
    };
  endfunction

  // Observe the outputs of this cycle
  function automatic void observe();
    bit flush_before;
    flush_before = flush_history[0];

    // Request credits
    if (req_credit) begin
      check(!flush_before, "request credit returned during flush");
      host_req_credits++;
      check(host_req_credits <= DEPTH, $sformatf(
            "host holds %0d request credits, above %0d", host_req_credits, DEPTH));
    end

    // Ingress faults
    if (ingress_fault_valid) begin
      check(ingress_expect.size() != 0, $sformatf(
            "unexpected ingress fault code %0d tag %0d", ingress_fault.code, ingress_fault.tag));
      if (ingress_expect.size() != 0) begin
        case (ingress_fault.code)
          GX_FAULT_TAG_BUSY: seen_tag_busy++;
          GX_FAULT_NO_CREDIT: seen_no_credit++;
          GX_FAULT_FLUSHING: seen_flushing++;
          default: ;
        endcase
        check(ingress_fault == ingress_expect[0], $sformatf(
              "ingress fault %0d tag %0d, expected %0d tag %0d",
              ingress_fault.code,
              ingress_fault.tag,
              ingress_expect[0].code,
              ingress_expect[0].tag
              ));
        check(cycle - ingress_expect_cycle[0] <= 3, "ingress fault late");
        void'(ingress_expect.pop_front());
        void'(ingress_expect_cycle.pop_front());
      end
    end
    if (ingress_expect.size() != 0) begin
      check(cycle - ingress_expect_cycle[0] <= 3, "ingress fault missing");
      if (cycle - ingress_expect_cycle[0] > 3) begin
        void'(ingress_expect.pop_front());
        void'(ingress_expect_cycle.pop_front());
      end
    end

    // Firewall faults
    if (decode_fault_valid) begin
      check(decode_expect.size() != 0, $sformatf(
            "unexpected decoder fault tag %0d", decode_fault.tag));
      if (decode_expect.size() != 0) begin
        check(decode_fault == decode_expect[0], $sformatf(
              "firewall fault tag %0d info %0h, expected tag %0d info %0h",
              decode_fault.tag,
              decode_fault.info,
              decode_expect[0].tag,
              decode_expect[0].info
              ));
        void'(decode_expect.pop_front());
      end
    end

    // Egress faults
    if (egress_fault_valid) begin
      check(egress_fault.host == GX_HOST_W'(HOST), "egress fault host");
      if (egress_fault.code == GX_FAULT_HOST_MEM) begin
        check(0, $sformatf(
              "egress logged HOST_MEM for tag %0d, which the channel logs", egress_fault.tag));
      end else if (egress_fault.code == GX_FAULT_CREDIT_STALL) begin
        check(stall_timeout != 0, "CREDIT_STALL with the timeout disabled");
        check(!stall_seen, "second CREDIT_STALL in one stall");
        check(
            waiting_since >= 0 && cycle >= waiting_since + int'(stall_timeout) + 1 &&
              cycle <= waiting_since + int'(stall_timeout) + 7,
            $sformatf("CREDIT_STALL at %0d, waiting since %0d", cycle, waiting_since));
        stall_seen = 1;
        stall_faults++;
      end else begin
        check(0, $sformatf("egress fault code %0d", egress_fault.code));
      end
    end

    // Decoder errors reach the egress
    if (derr_valid) begin
      int t;
      t = int'(derr.tag);
      check(tags[t].outstanding && tags[t].passed_ingress && !tags[t].passed_decoder, $sformatf(
            "decoder error for tag %0d not in flight", t));
      check(tags[t].firewall, $sformatf("decoder error for tag %0d that hits an extent", t));
      check(derr.op == tags[t].op, "decoder error op");
      tags[t].passed_decoder = 1;
      tags[t].done = 1;
      tags[t].done_cycle = cycle;
      last_cpl_cycle[t] = cycle;
      last_cpl_error[t] = 1;
      if (tags[t].op == GX_OP_READ) begin
        reads_past_decoder++;
      end
    end

    // Write data read in the previous cycle
    for (int c = 0; c < NC; c++) begin
      if (read_wait_data[c]) begin
        int j;
        int t;
        j = read_job[c];
        t = jobs[c][j].tag;
        check(wdb_read_data.data == tags[t].data && wdb_read_data.strb == tags[t].strb, $sformatf(
              "write data of tag %0d differs at the read port", t));
        jobs[c][j].data_read = 1;
        seen_wdb_read++;
        jobs[c][j].ready_cycle = cycle + int'(pick(latency_min, latency_max));
        if (jobs[c][j].late) begin
          jobs[c][j].ready_cycle += int'(pair_skew);
        end
        read_wait_data[c] = 0;
        read_job[c] = -1;
      end
    end

    // Responses
    if (rsp_valid) begin
      int t;
      logic [511:0] expect_data;
      gx_status_e expect_status;
      t = int'(rsp.tag);
      check(!flush_before, "response sent during flush");
      check(host_rsp_credits > 0, "response without a credit");
      host_rsp_credits--;
      check(tags[t].outstanding && tags[t].done, $sformatf(
            "response for tag %0d that is not complete", t));
      check(cycle > tags[t].done_cycle, "response before its completion");
      check(rsp.op == tags[t].op, $sformatf("response op of tag %0d", t));
      expect_status = tags[t].firewall ? GX_STATUS_ADDR_ERROR :
          (tags[t].mem_error ? GX_STATUS_MEM_ERROR : GX_STATUS_OKAY);
      check(rsp.status == expect_status, $sformatf(
            "tag %0d status %0d, expected %0d", t, rsp.status, expect_status));
      expect_data = (tags[t].op == GX_OP_READ && expect_status == GX_STATUS_OKAY) ?
          tags[t].read_data : '0;
      check(rsp.data == expect_data, $sformatf("response data of tag %0d", t));
      if (expect_data != '0) begin
        seen_read_data++;
      end
      if (tags[t].pair) begin
        seen_pair_merged++;
        if (tags[t].mem_error) begin
          seen_pair_error++;
        end
      end
      check(tag_release_valid && tag_release_tag == rsp.tag, "tag release with the response");
      if (measure_latency && last_cpl_error[t]) begin
        if (cycle - last_cpl_cycle[t] > worst_error_latency) begin
          worst_error_latency = cycle - last_cpl_cycle[t];
        end
      end else if (measure_latency) begin
        if (cycle - last_cpl_cycle[t] > worst_latency) begin
          worst_latency = cycle - last_cpl_cycle[t];
        end
      end
    end

    // Tag releases free the tag in the model
    if (tag_release_valid) begin
      int t;
      t = int'(tag_release_tag);
      check(tags[t].outstanding && tags[t].done, $sformatf("tag %0d released while not complete", t
            ));
      check(rsp_valid || flush_before, $sformatf("tag %0d dropped outside a flush", t));
      if (!rsp_valid) begin
        seen_flush_drop++;
      end
      if (tags[t].outstanding) begin
        if (tags[t].op == GX_OP_READ && tags[t].passed_decoder) begin
          reads_past_decoder--;
        end
        if (tags[t].op == GX_OP_WRITE && tags[t].passed_ingress) begin
          writes_past_ingress--;
        end
        tags[t].outstanding = 0;
        outstanding--;
      end
    end

    check(reads_past_decoder <= int'(ENTRIES), "more reads past the decoder than entries");
    check(writes_past_ingress <= int'(WDB_LIMIT), "more writes past the ingress than rows");

    // Flush done only with nothing outstanding
    if (flush_done) begin
      check(flush_before && outstanding == 0, $sformatf(
            "flush_done with %0d requests outstanding", outstanding));
    end

    // Credit stall model
    begin
      bit any_ready;
      any_ready = 0;
      for (int t = 0; t < GX_TAGS; t++) begin
        if (tags[t].outstanding && tags[t].done) begin
          any_ready = 1;
        end
      end
      if (rsp_valid || !any_ready || host_rsp_credits > 0 || flush_before) begin
        if (waiting_since >= 0 && stall_timeout != 0 && !stall_seen && !rsp_valid) begin
          check(cycle - waiting_since <= int'(stall_timeout) + 7,
                "stall ended without a CREDIT_STALL fault");
        end
        waiting_since = -1;
        stall_seen = 0;
      end else if (waiting_since < 0) begin
        waiting_since = cycle;
      end
      if (waiting_since >= 0 && stall_timeout != 0 && !stall_seen) begin
        check(cycle - waiting_since <= int'(stall_timeout) + 7, "CREDIT_STALL fault missing");
      end
    end
  endfunction

  // Present a request and predict its outcome
  function automatic void drive_host(bit first_cycle);
    bit send;
    bit flushing;
    int t;
    longint page;
    longint pool;
    bit hit;
    gx_fault_t fault;

    flushing = flush_req;
    req_valid = 0;
    send = chance(p_send);
    if (host_req_credits == 0 && !flushing && !chance(p_no_credit)) begin
      send = 0;
    end
    if (!send) begin
      return;
    end

    // Choose a tag
    t = -1;
    if (chance(p_busy_tag) && outstanding > 0) begin
      for (int tries = 0; tries < 16 && t < 0; tries++) begin
        int candidate;
        candidate = $urandom % GX_TAGS;
        if (tags[candidate].outstanding) begin
          t = candidate;
        end
      end
    end
    for (int tries = 0; tries < 64 && t < 0; tries++) begin
      int candidate;
      candidate = $urandom % GX_TAGS;
      if (!tags[candidate].outstanding) begin
        t = candidate;
      end
    end
    if (t < 0) begin
      return;
    end

    page = draw_page();
    req_valid = 1;
    req.op = chance(p_write) ? GX_OP_WRITE : GX_OP_READ;
    req.tag = GX_TAG_W'(t);
    req.line_addr = {GX_HPAGE_W'(page), GX_LINE_W'($urandom)};
    req.data = random_line();
    req.strb = {$urandom, $urandom};

    // A request in the first cycle after reset is ignored
    if (first_cycle) begin
      seen_ignored++;
      return;
    end

    fault = '0;
    fault.host = GX_HOST_W'(HOST);
    fault.tag = req.tag;
    fault.info = req.line_addr[GX_AXI_ADDR_W-1:0];
    if (flushing) begin
      fault.code = GX_FAULT_FLUSHING;
    end else if (host_req_credits == 0) begin
      fault.code = GX_FAULT_NO_CREDIT;
    end else begin
      host_req_credits--;
      if (tags[t].outstanding) begin
        fault.code = GX_FAULT_TAG_BUSY;
      end else begin
        hit = translate(page, pool);
        tags[t] = empty_tag();
        tags[t].outstanding = 1;
        tags[t].op = req.op;
        tags[t].line = req.line_addr;
        tags[t].data = req.data;
        tags[t].strb = req.strb;
        tags[t].firewall = !hit;
        tags[t].pool = pool;
        outstanding++;
        seen_accept++;
        if (hit) begin
          seen_hit++;
        end else begin
          seen_firewall++;
        end
        if (!hit) begin
          fault.code = GX_FAULT_FIREWALL;
          decode_expect.push_back(fault);
        end
        return;
      end
    end
    ingress_expect.push_back(fault);
    ingress_expect_cycle.push_back(cycle);
  endfunction

  // Give response credits
  function automatic void drive_rsp_credit();
    rsp_credit = 0;
    if (flush_req || withhold_credits) begin
      return;
    end
    if (host_rsp_credits < int'(HOST_CREDIT_MAX) && chance(p_rsp_credit)) begin
      rsp_credit = 1;
    end
  endfunction

  // Drive the bank and channel models
  function automatic void drive_memory();
    for (int b = 0; b < BANKS; b++) begin
      dreq_ready[b] = chance(p_dreq_ready);
      terr_valid[b] = 0;
      if (terr_queue[b].size() != 0 && terr_ready_cycle[b][0] <= cycle) begin
        terr_valid[b] = 1;
        terr[b].tag = GX_TAG_W'(terr_queue[b][0]);
        terr[b].op = tags[terr_queue[b][0]].op;
      end
    end

    for (int c = 0; c < NC; c++) begin
      // Ask for write data
      if (read_job[c] < 0 && !read_wait_data[c]) begin
        for (int j = 0; j < GX_TAGS; j++) begin
          if (read_job[c] < 0 && jobs[c][j].valid && !jobs[c][j].data_read &&
              jobs[c][j].ready_cycle <= cycle) begin
            read_job[c] = j;
            read_wait_cycles[c] = 0;
          end
        end
      end
      wdb_read_valid[c]   = (read_job[c] >= 0) && !read_wait_data[c];
      wdb_read_index[c]   = (read_job[c] >= 0) ? GX_WDB_W'(jobs[c][read_job[c]].wdb_index) : '0;

      // Offer a completion
      cpl_ready_before[c] = cpl_ready[c];
      if (present_job[c] < 0) begin
        int start;
        start = $urandom % GX_TAGS;
        for (int n = 0; n < GX_TAGS; n++) begin
          int j;
          j = (start + n) % GX_TAGS;
          if (present_job[c] < 0 && jobs[c][j].valid && jobs[c][j].data_read &&
              jobs[c][j].ready_cycle <= cycle) begin
            present_job[c]  = j;
            present_data[c] = random_line();
          end
        end
      end
      cpl_valid[c] = present_job[c] >= 0;
      if (present_job[c] >= 0) begin
        job_t job;
        job = jobs[c][present_job[c]];
        cpl[c].op = job.is_write ? GX_OP_WRITE : GX_OP_READ;
        cpl[c].host = GX_HOST_W'(HOST);
        cpl[c].tag = GX_TAG_W'(job.tag);
        cpl[c].pair = job.pair;
        cpl[c].status = job.error ? GX_STATUS_MEM_ERROR : GX_STATUS_OKAY;
        cpl[c].data = job.is_write ? '0 : present_data[c];
      end else begin
        cpl[c] = '0;
      end
    end
  endfunction

  // Route a request that reached a bank
  function automatic void route(int t);
    int c;
    int other;
    if (chance(p_terr)) begin
      int b;
      b = bank_of(tags[t].pool);
      terr_queue[b].push_back(t);
      terr_ready_cycle[b].push_back(cycle + int'(pick(1, 6)));
      tags[t].halves = 1;
      return;
    end
    c = $urandom % NC;
    if (tags[t].op == GX_OP_WRITE && NC > 1 && chance(p_pair)) begin
      other = (c + 1 + ($urandom % (NC - 1))) % NC;
      tags[t].halves = 2;
      tags[t].pair = 1;
      add_job(c, t, 1, 1, 0, int'(dreq.wdb_index), int'(pick(1, 4)));
      add_job(other, t, 1, 1, 1, int'(dreq.wdb_index), int'(pick(1, 4)));
    end else if (tags[t].op == GX_OP_WRITE) begin
      tags[t].halves = 1;
      add_job(c, t, 1, 0, 0, int'(dreq.wdb_index), int'(pick(1, 4)));
    end else begin
      tags[t].halves = 1;
      add_job(c, t, 0, 0, 0, 0, int'(pick(latency_min, latency_max)));
    end
  endfunction

  // Record the transfers of this cycle
  function automatic void commit();
    // Ingress to decoder
    if (ireq_valid && ireq_ready) begin
      int t;
      t = int'(ireq.tag);
      check(tags[t].outstanding && !tags[t].passed_ingress, $sformatf(
            "request tag %0d left the ingress twice or unexpectedly", t));
      check(ireq.op == tags[t].op && ireq.line_addr == tags[t].line, $sformatf(
            "request tag %0d changed in the ingress", t));
      tags[t].passed_ingress = 1;
      if (tags[t].op == GX_OP_WRITE) begin
        writes_past_ingress++;
      end
    end

    // Decoder to bank
    check($onehot0(dreq_valid), "two banks valid");
    for (int b = 0; b < BANKS; b++) begin
      if (dreq_valid[b] && dreq_ready[b]) begin
        int t;
        t = int'(dreq.tag);
        check(tags[t].outstanding && tags[t].passed_ingress && !tags[t].passed_decoder, $sformatf(
              "bank request for tag %0d not in flight", t));
        check(!tags[t].firewall, $sformatf("tag %0d misses every extent but reached a bank", t));
        check(dreq.op == tags[t].op, "bank request op");
        check(longint'(dreq.page) == tags[t].pool, $sformatf(
              "tag %0d pool page %0h, expected %0h", t, dreq.page, tags[t].pool));
        check(dreq.line == tags[t].line[GX_LINE_W-1:0], "bank request line");
        check(b == bank_of(tags[t].pool), $sformatf("tag %0d sent to bank %0d", t, b));
        tags[t].passed_decoder = 1;
        if (tags[t].op == GX_OP_READ) begin
          reads_past_decoder++;
        end
        route(t);
      end
    end

    // Table errors
    for (int b = 0; b < BANKS; b++) begin
      if (terr_valid[b] && terr_ready[b]) begin
        int t;
        t = terr_queue[b].pop_front();
        void'(terr_ready_cycle[b].pop_front());
        seen_terr++;
        tags[t].mem_error = 1;
        tags[t].done = 1;
        tags[t].done_cycle = cycle;
        last_cpl_cycle[t] = cycle;
        last_cpl_error[t] = 1;
      end
    end

    // Write-data read grants
    check($onehot0(wdb_read_grant), "two write-data grants");
    check((wdb_read_grant & ~wdb_read_valid) == '0, "write-data grant without a request");
    check((wdb_read_valid == '0) || (wdb_read_grant != '0), "write-data port idle with requests");
    for (int c = 0; c < NC; c++) begin
      if (wdb_read_valid[c]) begin
        if (wdb_read_grant[c]) begin
          read_wait_data[c] = 1;
        end else begin
          read_wait_cycles[c]++;
          check(read_wait_cycles[c] < int'(NC), "write-data read waited past its round");
        end
      end
    end

    // Completions
    for (int c = 0; c < NC; c++) begin
      check(cpl_ready[c] == cpl_ready_before[c], "cpl_ready changed with cpl_valid");
      if (cpl_valid[c] && cpl_ready[c]) begin
        int j;
        int t;
        j = present_job[c];
        t = jobs[c][j].tag;
        if (jobs[c][j].error) begin
          tags[t].mem_error = 1;
          seen_host_mem++;
        end
        if (!jobs[c][j].is_write) begin
          tags[t].read_data = present_data[c];
        end
        tags[t].halves--;
        if (tags[t].halves == 0) begin
          tags[t].done = 1;
          tags[t].done_cycle = cycle;
        end
        last_cpl_cycle[t] = cycle;
        last_cpl_error[t] = 0;
        jobs[c][j].valid = 0;
        present_job[c] = -1;
      end
    end
  endfunction

  // Run the models once a cycle
  // Outputs are sampled and inputs driven at the falling edge, and the
  // transfers of the cycle are recorded once the inputs have settled.
  event cycle_event;
  bit   first_cycle_pending;

  function automatic void step();
    observe();

    // Both sides start from zero credits when the flush ends
    if (flush_req && !flush_want) begin
      host_req_credits = 0;
      host_rsp_credits = 0;
    end
    flush_req = flush_want;
    drive_host(first_cycle_pending);
    first_cycle_pending = 0;
    drive_rsp_credit();
    if (rsp_credit) begin
      host_rsp_credits++;
      host_rsp_given_total++;
    end
    drive_memory();
    for (int i = HISTORY - 1; i > 0; i--) begin
      flush_history[i] = flush_history[i-1];
    end
    flush_history[0] = flush_req;
  endfunction

  initial begin
    void'($urandom(run_seed() ^ 32'h5a5a_0f0f));
    forever begin
      @(negedge clk);
      cycle++;
      if (rst_n) begin
        step();
        #1;
        commit();
      end else begin
        check_reset_outputs();
        #1;
      end
      ->cycle_event;
    end
  end

  task automatic run(int cycles);
    repeat (cycles) @(cycle_event);
  endtask

  // Set ordinary traffic
  function automatic void knobs_default();
    p_send = 50;
    p_write = 50;
    p_no_credit = 0;
    p_busy_tag = 0;
    p_rsp_credit = 60;
    p_dreq_ready = 80;
    p_terr = 3;
    p_pair = 20;
    p_mem_error = 3;
    latency_min = 1;
    latency_max = 12;
    pair_skew = 0;
    withhold_credits = 0;
  endfunction

  // Reset with the first cycle checked
  task automatic apply_reset(int hold);
    int pulses;
    int first_pulse;
    bit consecutive;
    rst_n = 0;
    flush_req = 0;
    flush_want = 0;
    drive_idle();
    model_reset();
    run(hold);
    @(posedge clk);
    #1;
    rst_n = 1;
    reset_release_cycle = cycle + 1;
    first_cycle_pending = 1;

    // Present a request in the first cycle after reset, which is ignored,
    // and one in the next, which uses the first credit as it arrives.
    p_send = 100;
    p_no_credit = 100;
    run(1);
    check(!req_credit, "request credit in the first cycle after reset");
    p_no_credit = 0;
    pulses = 0;
    first_pulse = -1;
    consecutive = 1;
    for (int i = 0; i < int'(DEPTH) + 6; i++) begin
      run(1);
      p_send = 0;
      if (req_credit) begin
        if (first_pulse < 0) begin
          first_pulse = cycle;
        end else if (pulses < int'(DEPTH) && cycle != first_pulse + pulses) begin
          consecutive = 0;
        end
        pulses++;
      end
    end
    knobs_default();

    // The credit of the early request comes back after the initial ones
    check(first_pulse == reset_release_cycle + 1, $sformatf(
          "first request credit in cycle %0d after reset", first_pulse - reset_release_cycle));
    check(consecutive, "request credits after reset not one per cycle");
    check(pulses == int'(DEPTH) + 1, $sformatf(
          "%0d request credits after reset, expected %0d", pulses, DEPTH + 1));
  endtask

  // Wait until every request is answered
  task automatic quiesce(string phase);
    int limit;
    p_send = 0;
    withhold_credits = 0;
    p_rsp_credit = 90;
    p_dreq_ready = 100;
    limit = 4000;
    while ((outstanding != 0 || ingress_expect.size() != 0 || decode_expect.size() != 0)
           && limit > 0) begin
      run(1);
      limit--;
    end
    run(10);
    check(outstanding == 0, $sformatf("%s: %0d requests never answered", phase, outstanding));
    check(decode_expect.size() == 0, $sformatf(
          "%s: %0d firewall faults missing", phase, decode_expect.size()));
    check(
        host_req_credits == int'(DEPTH), $sformatf(
        "%s: host holds %0d request credits when idle, expected %0d", phase, host_req_credits, DEPTH
        ));
    $display("[%s] %s: idle after %0d cycles, %0d checks, %0d errors", NAME, phase, cycle, checks,
             errors);
  endtask

  // Flush the port and check the restart
  task automatic flush_port(int extra_requests);
    int limit;
    int pulses;
    int first_pulse;
    int fall_cycle;
    flush_want  = 1;
    p_no_credit = 0;
    for (int i = 0; i < extra_requests; i++) begin
      run(1);
    end
    p_send = 0;
    limit  = 4000;
    while (!flush_done && limit > 0) begin
      run(1);
      limit--;
    end
    check(flush_done, "flush_done never came");
    run(3);
    check(flush_done, "flush_done fell while flushing");
    flush_want = 0;
    fall_cycle = cycle + 1;
    p_dreq_ready = 80;
    pulses = 0;
    first_pulse = -1;

    // A request in the cycle the flush ends has no credit, whatever the host
    // held before the flush
    p_send = 100;
    p_no_credit = 100;
    for (int i = 0; i < int'(DEPTH) + 6; i++) begin
      run(1);
      p_send = 0;
      p_no_credit = 0;
      if (req_credit) begin
        pulses++;
        if (first_pulse < 0) begin
          first_pulse = cycle;
        end
      end
    end
    check(pulses == int'(DEPTH) && first_pulse - fall_cycle <= 3, $sformatf(
          "%0d request credits after the flush, first %0d cycles after",
          pulses,
          first_pulse - fall_cycle
          ));
    check(host_req_credits == int'(DEPTH), "request credits after the flush");
  endtask

  // Check one read and one write and the response latency
  task automatic test_basic();
    $display("[%s] basic read and write, response latency", NAME);
    knobs_default();
    p_terr = 0;
    p_pair = 0;
    p_mem_error = 0;
    p_send = 0;
    run(30);
    measure_latency = 1;
    worst_latency = 0;
    worst_error_latency = 0;
    for (int n = 0; n < 40; n++) begin
      p_send = 100;
      run(1);
      p_send = 0;
      run(40);
    end
    measure_latency = 0;
    check(worst_latency > 0 && worst_latency <= 2, $sformatf(
          "completion to response took %0d cycles when idle", worst_latency));
    check(worst_error_latency <= 3, $sformatf(
          "error to response took %0d cycles when idle", worst_error_latency));
    $display("[%s] idle response latency: completion %0d cycles, error %0d cycles", NAME,
             worst_latency, worst_error_latency);
    quiesce("basic");
  endtask

  // Drop duplicate tags and requests without credit
  task automatic test_drops();
    $display("[%s] duplicate tags and requests without credit", NAME);
    knobs_default();
    p_busy_tag = 40;
    p_no_credit = 30;
    p_send = 70;
    withhold_credits = 1;
    run(300);
    withhold_credits = 0;
    quiesce("drops");
  endtask

  // Merge write pairs with skewed halves
  task automatic test_pairs();
    $display("[%s] write pairs", NAME);
    knobs_default();
    p_write = 100;
    p_pair = 100;
    p_terr = 0;
    pair_skew = 20;
    p_mem_error = 15;
    run(600);
    quiesce("pairs");
    knobs_default();
  endtask

  // Raise the credit stall fault
  task automatic test_stall();
    int faults_before;
    int limit;
    $display("[%s] credit stall", NAME);
    knobs_default();
    p_terr = 0;
    p_mem_error = 0;
    stall_timeout = 25;
    regs.credit_timeout = stall_timeout;
    stall_faults = 0;
    run(5);

    // Use up the credits until a response waits
    withhold_credits = 1;
    p_send = 80;
    limit = 5000;
    while (waiting_since < 0 && limit > 0) begin
      run(1);
      limit--;
    end
    check(waiting_since >= 0, "the host never ran out of response credits");
    run(int'(stall_timeout) + 100);
    check(stall_faults == 1, $sformatf("%0d CREDIT_STALL faults in a long stall", stall_faults));

    // End the stall with one credit, then stall again
    faults_before = stall_faults;
    withhold_credits = 0;
    p_rsp_credit = 100;
    run(1);
    withhold_credits = 1;
    limit = 5000;
    while (waiting_since < 0 && limit > 0) begin
      run(1);
      limit--;
    end
    check(waiting_since >= 0, "no second stall");
    run(int'(stall_timeout) + 100);
    check(stall_faults == faults_before + 1, $sformatf(
          "%0d CREDIT_STALL faults after the second stall", stall_faults - faults_before));
    withhold_credits = 0;
    quiesce("stall");
    stall_timeout = 0;
    regs.credit_timeout = 0;
    run(5);
  endtask

  // Flush with requests outstanding
  task automatic test_flush();
    $display("[%s] flush with requests outstanding", NAME);
    knobs_default();
    p_send = 80;
    latency_max = 40;
    withhold_credits = 1;
    run(80);
    p_send = 50;
    flush_port(40);
    knobs_default();
    run(200);
    quiesce("flush");
  endtask

  // Random traffic with resets and flushes
  task automatic test_random();
    int next_reset;
    int next_flush;
    int resets;
    int flushes;
    $display("[%s] random traffic for %0d cycles", NAME, RANDOM_CYCLES);
    knobs_default();
    next_reset = int'(pick(RANDOM_CYCLES / 4, RANDOM_CYCLES / 2));
    next_flush = int'(pick(500, 2000));
    resets = 0;
    flushes = 0;
    for (int i = 0; i < int'(RANDOM_CYCLES); i++) begin
      if (i % 500 == 0) begin
        p_send = pick(10, 100);
        p_write = pick(0, 100);
        p_no_credit = pick(0, 3);
        p_busy_tag = pick(0, 5);
        p_rsp_credit = pick(5, 100);
        p_dreq_ready = pick(20, 100);
        p_pair = pick(0, 50);
        p_terr = pick(0, 5);
        p_mem_error = pick(0, 5);
        latency_max = pick(2, 60);
        withhold_credits = chance(20);
      end
      if (i == next_reset) begin
        $display("[%s] reset in mid-traffic at cycle %0d, %0d outstanding", NAME, cycle,
                 outstanding);
        apply_reset(int'(pick(1, 5)));
        knobs_default();
        resets++;
      end else if (i == next_flush) begin
        $display("[%s] flush in mid-traffic at cycle %0d, %0d outstanding", NAME, cycle,
                 outstanding);
        flush_port(int'(pick(0, 20)));
        flushes++;
        next_flush = i + int'(pick(1000, 4000));
      end else begin
        run(1);
      end
    end
    quiesce("random");
    check(resets == 1 && flushes > 0, "random phase missed its reset or flush");
  endtask

  // Extent set of the large and small builds
  function automatic void setup_extents(bit top_of_pool);
    longint page_top;
    page_top = 64'd1 << GX_HPAGE_W;
    for (int k = 0; k < GX_MAX_EXTENTS; k++) begin
      extent_model[k] = '{base: 0, count: 0, pool_page: 0};
    end
    if (EXTENTS == 1) begin
      pool_base = 32;
      pool_pages = 40;
      extent_model[0] = '{base: 64'h40, count: 60, pool_page: 20};
      if (top_of_pool) begin
        pool_base = (64'd1 << GX_POOL_PAGE_W) - 64;
        pool_pages = 100;
        extent_model[0] = '{base: page_top - 50, count: 50, pool_page: pool_base + 30};
      end
      return;
    end
    pool_base = 64'h1230;
    pool_pages = 3000;
    extent_model[0] = '{base: 64'h100000, count: 64, pool_page: pool_base};
    extent_model[1] = '{base: 64'h200000, count: 200, pool_page: pool_base - 20};
    extent_model[2] = '{base: 64'h300000, count: 100, pool_page: pool_base + pool_pages - 30};
    extent_model[3] = '{base: 64'h100010, count: 0, pool_page: pool_base + 500};
    extent_model[4] = '{base: 64'h100020, count: 64, pool_page: pool_base + 1000};
    extent_model[5] = '{base: page_top - 20, count: 20, pool_page: pool_base + 2000};
    extent_model[6] = '{base: 64'h500000, count: 64'h2000_0000, pool_page: pool_base + 2500};
    extent_model[7] = '{base: 64'h200000, count: 10, pool_page: pool_base + 100};
    if (top_of_pool) begin
      pool_base = (64'd1 << GX_POOL_PAGE_W) - 64;
      pool_pages = 100;
      extent_model[0] = '{base: 64'h700000, count: 100, pool_page: pool_base + 10};
      extent_model[1] = '{base: 64'h800000, count: 30, pool_page: pool_base - 10};
    end
  endfunction

  // Take the fixed seed unless a run asks for another
  function automatic int unsigned run_seed();
    int unsigned value;
    value = SEED;
    if ($value$plusargs("frontend_seed=%d", value)) begin
      value = value * 7919 + SEED;
    end
    return value;
  endfunction

  initial begin
    done = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    checks = 0;
    errors = 0;
    stall_timeout = 0;
    stall_faults = 0;
    measure_latency = 0;
    seen_accept = 0;
    seen_hit = 0;
    seen_firewall = 0;
    seen_tag_busy = 0;
    seen_no_credit = 0;
    seen_flushing = 0;
    seen_ignored = 0;
    seen_pair_merged = 0;
    seen_pair_error = 0;
    seen_wdb_read = 0;
    seen_terr = 0;
    seen_host_mem = 0;
    seen_flush_drop = 0;
    seen_read_data = 0;
    $display("[%s] seed %0d", NAME, run_seed());
    void'($urandom(run_seed()));
    rst_n = 0;
    flush_req = 0;
    flush_want = 0;
    drive_idle();
    knobs_default();
    setup_extents(0);
    program_regs(0);

    $display("[%s] reset, an access in the first cycle, credits after reset", NAME);
    apply_reset(3);
    test_basic();
    test_drops();
    test_pairs();
    test_stall();
    test_flush();

    $display("[%s] extents at the top of the pool page range", NAME);
    setup_extents(1);
    program_regs(0);
    run(6);
    knobs_default();
    run(1500);
    quiesce("pool top");
    setup_extents(0);
    program_regs(0);
    run(6);

    test_random();

    // Every scenario must have happened
    $display(
        "[%s] accepted %0d (hits %0d, firewall %0d), TAG_BUSY %0d, NO_CREDIT %0d, FLUSHING %0d",
        NAME, seen_accept, seen_hit, seen_firewall, seen_tag_busy, seen_no_credit, seen_flushing);
    $display("[%s] ignored after reset %0d, pairs %0d (with error %0d), write-data reads %0d",
             NAME, seen_ignored, seen_pair_merged, seen_pair_error, seen_wdb_read);
    $display(
        "[%s] read data %0d, table errors %0d, memory errors %0d, dropped in flush %0d, stalls %0d",
        NAME, seen_read_data, seen_terr, seen_host_mem, seen_flush_drop, stall_faults);
    check(seen_hit > 1000 && seen_firewall > 300, "too few extent hits or misses");
    check(seen_tag_busy > 10 && seen_no_credit > 10 && seen_flushing > 10, "too few drops");
    check(seen_ignored >= 2, "no access in the first cycle after reset");
    check(seen_pair_merged > 100 && seen_pair_error > 3, "too few write pairs");
    check(seen_wdb_read > 1000 && seen_read_data > 1000, "too few data transfers");
    check(seen_terr > 20 && seen_host_mem > 20, "too few memory errors");
    check(seen_flush_drop > 10, "too few responses dropped in a flush");
    passed = checks - errors;
    failed = errors;
    drive_idle();
    $display("[%s] %0d checks, %0d failed", NAME, checks, errors);
    done = 1;
  end

endmodule

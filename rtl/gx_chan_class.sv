// Channel class traffic

module gx_chan_class
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter bit NEAR = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic [12:0] class_share,

    // Class ports
    input  logic     [CFG.banks+1:0] creq_valid,
    output logic     [CFG.banks+1:0] creq_ready,
    input  gx_creq_t [CFG.banks+1:0] creq,
    output logic     [CFG.hosts-1:0] creq_host_ready,

    // Copy reads from tokens
    input  logic                                   token_push,
    input  logic [                 GX_CADDR_W-1:0] token_caddr,
    input  logic [                  GX_SLOT_W-1:0] token_slot,
    input  logic [                  GX_LINE_W-1:0] token_line,
    output logic [$clog2(CFG.class_depth + 1)-1:0] token_count,

    // Slot state
    input logic [CFG.slots-1:0] slot_aborted,
    input logic [CFG.slots-1:0] held_waiting,
    input logic [CFG.slots-1:0][gx_log2(CFG.hosts)-1:0] slot_host,

    // Hosts within their rate at the channel's read arbiter
    input logic [CFG.hosts-1:0]                  in_rate,
    input logic [CFG.hosts-1:0][GX_WEIGHT_W-1:0] weight,

    // Issue into the AXI queues
    input  logic                             ar_room,
    input  logic                             aw_room,
    input  logic                             w_room,
    output logic                             read_issue,
    output logic [gx_log2(CFG.trackers)-1:0] read_tracker,
    output logic [           GX_CADDR_W-1:0] read_caddr,
    output logic                             write_issue,
    output logic [gx_log2(CFG.trackers)-1:0] write_tracker,
    output logic [           GX_CADDR_W-1:0] write_caddr,
    output logic [            GX_DATA_W-1:0] write_data,

    // Class transfers accepted by the subordinate
    input logic ar_transfer,
    input logic aw_transfer,

    // Copies on host pool trackers
    input  logic                             pool_read_ok,
    input  logic [gx_log2(CFG.trackers)-1:0] pool_read_tracker,
    output logic                             read_borrow,
    input  logic                             pool_write_ok,
    input  logic [gx_log2(CFG.trackers)-1:0] pool_write_tracker,
    output logic                             write_borrow,
    output logic                             borrow_free_valid,
    output logic [gx_log2(CFG.trackers)-1:0] borrow_free_tracker,

    // Table traffic charged to a host
    output logic                          read_charge_valid,
    output logic [gx_log2(CFG.hosts)-1:0] read_charge_host,
    output logic                          write_charge_valid,
    output logic [gx_log2(CFG.hosts)-1:0] write_charge_host,

    // Responses for class trackers
    input logic                             r_valid,
    input logic [gx_log2(CFG.trackers)-1:0] r_id,
    input logic                             r_error,
    input logic [            GX_DATA_W-1:0] r_data,
    input logic                             b_valid,
    input logic [gx_log2(CFG.trackers)-1:0] b_id,
    input logic                             b_error,
    input logic                             r_borrowed,
    input logic                             b_borrowed,

    output logic     cres_valid,
    output gx_cres_t cres
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned MIGRATE_PORT = CFG.banks;
  localparam int unsigned HOST_W = gx_log2(CFG.hosts);
  localparam int unsigned TRACKER_W = gx_log2(CFG.trackers);
  localparam int unsigned TABLE = CFG.table_trackers;
  localparam int unsigned COPY = CFG.copy_trackers;
  localparam int unsigned CLASS = TABLE + COPY;
  localparam int unsigned POOL = CFG.trackers - CLASS;
  localparam int unsigned CLASS_W = gx_log2(CLASS);
  localparam int unsigned BORROW_W = gx_log2(POOL);
  localparam int unsigned SOURCE_W = GX_SOURCE_W - 2;
  localparam int unsigned SLOT_INDEX_W = gx_log2(CFG.slots);
  localparam int unsigned STARVE_W = 4;
  localparam logic [STARVE_W-1:0] STARVE_LIMIT = '1;

  typedef struct packed {
    logic [GX_CADDR_W-1:0] caddr;
    logic [GX_SLOT_W-1:0]  slot;
    logic [GX_LINE_W-1:0]  line;
  } token_t;

  typedef struct packed {
    gx_ckind_e kind;
    gx_src_unit_e unit;
    logic [SOURCE_W-1:0] source;
  } class_info_t;

  typedef enum logic {
    GROUP_TABLE = 1'b0,
    GROUP_COPY  = 1'b1
  } group_e;

  typedef enum logic {
    SOURCE_HOST = 1'b0,
    SOURCE_LIST = 1'b1
  } read_source_e;

  logic [CLASS-1:0] class_free;
  class_info_t class_info[CLASS];
  logic [CLASS-1:0] b_done;
  logic [CLASS-1:0] b_failed;
  logic pending_read;
  logic pending_write;
  group_e last_host_group;
  read_source_e last_read_source;
  group_e last_write_group;
  logic drop_valid;
  logic [GX_SLOT_W-1:0] drop_slot;
  logic [GX_LINE_W-1:0] drop_line;
  logic [STARVE_W-1:0] starve_count;

  logic read_allow;
  logic write_allow;
  logic token_valid;
  logic token_pop;
  token_t token_head;
  logic token_ready;
  logic token_aborted;
  logic token_drop;

  logic [HOSTS-1:0] queue_valid;
  logic [HOSTS-1:0] queue_pop;
  logic [HOST_W-1:0] token_host;
  logic [HOSTS-1:0] host_table;
  logic [HOSTS-1:0] host_copy;
  logic [HOSTS-1:0] host_request;
  logic [HOSTS-1:0] host_upper;
  logic [HOSTS-1:0] host_tiered;
  logic [HOSTS-1:0] host_grant;
  logic [HOST_W-1:0] host_pick;
  logic host_pick_valid;
  logic host_pick_copy;
  logic [HOST_W-1:0] copy_write_host;
  logic list_valid;
  gx_ckind_e port_read_kind;
  logic [GX_CADDR_W-1:0] port_read_caddr;
  gx_src_unit_e port_read_unit;
  logic [SOURCE_W-1:0] port_read_source;
  logic port_write_valid;
  gx_ckind_e port_write_kind;
  logic [GX_CADDR_W-1:0] port_write_caddr;
  gx_src_unit_e port_write_unit;
  logic [SOURCE_W-1:0] port_write_source;
  logic port_write_charge_valid;
  logic [HOST_W-1:0] port_write_charge_host;
  logic [GX_DATA_W-1:0] port_write_data;

  logic table_any;
  logic table_two;
  logic copy_any;
  logic copy_two;
  logic [CLASS_W-1:0] table_low;
  logic [CLASS_W-1:0] table_high;
  logic [CLASS_W-1:0] copy_low;
  logic [CLASS_W-1:0] copy_high;

  logic read_gate;
  logic copy_read_request;
  logic copy_read_ok;
  logic list_read_ok;
  logic read_pick_host;
  logic read_pick_list;
  logic read_pick_copy;
  logic read_pick_table;
  logic [CLASS_W-1:0] read_class;
  logic read_on_pool;

  logic write_gate;
  logic copy_write_request;
  logic table_write_ok;
  logic copy_write_ok;
  logic write_pick_copy;
  logic write_pick_table;
  logic [CLASS_W-1:0] write_class;
  logic copy_write_own;
  logic write_on_pool;

  logic [CLASS_W-1:0] r_class;
  logic [CLASS_W-1:0] b_class;
  logic b_any;
  logic [CLASS_W-1:0] b_pick;
  logic send_r;
  logic send_b;
  logic send_drop;
  logic borrow_b_any;
  logic [BORROW_W-1:0] borrow_b_pick;
  logic send_borrow_b;
  gx_ckind_e borrow_r_kind;
  gx_src_unit_e borrow_r_unit;
  logic [SOURCE_W-1:0] borrow_r_source;
  gx_ckind_e borrow_b_kind;
  gx_src_unit_e borrow_b_unit;
  logic [SOURCE_W-1:0] borrow_b_source;
  logic borrow_b_failed;

  if (TABLE < 1 || COPY < 1) begin : g_class_check
    $error("gx_chan_class: both class groups need trackers");
  end

  // Pace class traffic
  gx_share_limiter #(
      .SHARE_W(13),
      .WINDOW_LOG2(12)
  ) u_read_limiter (
      .clk(clk),
      .rst_n(rst_n),
      .share(class_share),
      .transfer(ar_transfer),
      .allow(read_allow)
  );

  gx_share_limiter #(
      .SHARE_W(13),
      .WINDOW_LOG2(12)
  ) u_write_limiter (
      .clk(clk),
      .rst_n(rst_n),
      .share(class_share),
      .transfer(aw_transfer),
      .allow(write_allow)
  );

  // Queue copy reads
  gx_fifo #(
      .T(token_t),
      .DEPTH(CFG.class_depth)
  ) u_token_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(token_push),
      .push_ready(token_ready),
      .push_data('{caddr: token_caddr, slot: token_slot, line: token_line}),
      .pop_valid(token_valid),
      .pop_ready(token_pop),
      .pop_data(token_head),
      .count(token_count)
  );

  assign token_aborted = slot_aborted[SLOT_INDEX_W'(token_head.slot)];
  assign token_drop = token_valid && token_aborted && !drop_valid;
  assign copy_read_request = token_valid && !token_aborted;

  // Take table, list and copy-write requests from the class ports
  gx_chan_class_ports #(
      .CFG (CFG),
      .NEAR(NEAR)
  ) u_ports (
      .clk(clk),
      .rst_n(rst_n),
      .creq_valid(creq_valid),
      .creq_ready(creq_ready),
      .creq(creq),
      .creq_host_ready(creq_host_ready),
      .queue_valid(queue_valid),
      .queue_pop(queue_pop),
      .list_pick(read_pick_list),
      .host_pick(host_pick),
      .list_valid(list_valid),
      .list_take(read_issue && read_pick_list),
      .read_kind(port_read_kind),
      .read_caddr(port_read_caddr),
      .read_unit(port_read_unit),
      .read_source(port_read_source),
      .write_valid(port_write_valid),
      .write_take(write_issue && write_pick_table),
      .write_kind(port_write_kind),
      .write_caddr(port_write_caddr),
      .write_unit(port_write_unit),
      .write_source(port_write_source),
      .write_charge_valid(port_write_charge_valid),
      .write_charge_host(port_write_charge_host),
      .write_data(port_write_data),
      .copy_write_take(write_issue && write_pick_copy)
  );

  assign copy_write_request = creq_valid[MIGRATE_PORT]
      && creq[MIGRATE_PORT].kind == GX_CLS_COPY_WRITE;

  // Find free class trackers, lowest for reads and highest for writes
  always_comb begin
    table_low  = '0;
    table_high = '0;
    copy_low   = '0;
    copy_high  = '0;
    for (int c = TABLE - 1; c >= 0; c--) begin
      if (class_free[c]) begin
        table_low = CLASS_W'(c);
      end
    end
    for (int c = 0; c < TABLE; c++) begin
      if (class_free[c]) begin
        table_high = CLASS_W'(c);
      end
    end
    for (int c = CLASS - 1; c >= TABLE; c--) begin
      if (class_free[c]) begin
        copy_low = CLASS_W'(c);
      end
    end
    for (int c = TABLE; c < CLASS; c++) begin
      if (class_free[c]) begin
        copy_high = CLASS_W'(c);
      end
    end
  end

  assign table_any  = (class_free[TABLE-1:0] != '0);
  assign table_two  = table_any && (table_low != table_high);
  assign copy_any   = (class_free[CLASS-1:TABLE] != '0);
  assign copy_two   = copy_any && (copy_low != copy_high);

  // Pick the host of the next charged class read
  // Each host's table reads and the copy reads of its pages are ranked by the
  // tiers of the channel's read arbiter. A copy of a line with a held write
  // goes first within its host's grant only, so a host that writes to its
  // migrating lines cannot hold off the table reads of others.
  assign token_host = slot_host[SLOT_INDEX_W'(token_head.slot)];

  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      host_table[h]   = queue_valid[h] && table_any;
      host_copy[h]    = copy_read_ok && token_host == HOST_W'(h);
      host_request[h] = host_table[h] || host_copy[h];
    end
  end

  assign host_upper  = host_request & in_rate;
  assign host_tiered = (host_upper != '0) ? host_upper : host_request;

  gx_wrr_arb #(
      .N(HOSTS),
      .WEIGHT_W(GX_WEIGHT_W)
  ) u_host_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(host_tiered),
      .weight(weight),
      .advance(read_issue && read_pick_host),
      .grant(host_grant),
      .grant_index(host_pick),
      .grant_valid(host_pick_valid)
  );

  assign host_pick_copy = host_copy[host_pick] && (!host_table[host_pick]
      || held_waiting[SLOT_INDEX_W'(token_head.slot)] || last_host_group == GROUP_TABLE);

  // Arbitrate class reads
  // Reads charged to hosts and list reads alternate. One class transfer per
  // direction waits for acceptance at a time, because the limiter pays for it
  // only then. Reads also stop while a write response has waited too long,
  // since read data takes the broadcast first.
  assign read_gate = read_allow && !pending_read && ar_room && (starve_count != STARVE_LIMIT);
  assign copy_read_ok = copy_read_request && (copy_any || pool_read_ok);
  assign list_read_ok = list_valid && table_any;
  assign read_pick_host = host_pick_valid && (!list_read_ok || last_read_source == SOURCE_LIST);
  assign read_pick_list = list_read_ok && !read_pick_host;
  assign read_pick_copy = read_pick_host && host_pick_copy;
  assign read_pick_table = read_pick_list || (read_pick_host && !host_pick_copy);
  assign read_issue = read_gate && (read_pick_host || read_pick_list);
  assign read_class = read_pick_copy ? copy_low : table_low;
  assign read_on_pool = read_pick_copy && !copy_any;
  assign read_borrow = read_issue && read_on_pool;
  assign read_tracker = read_on_pool ? pool_read_tracker : TRACKER_W'(POOL) + TRACKER_W'(read_class);
  assign read_caddr = read_pick_copy ? token_head.caddr : port_read_caddr;
  assign token_pop = (read_issue && read_pick_copy) || token_drop;

  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      queue_pop[h] = read_issue && read_pick_host && !host_pick_copy && host_pick == HOST_W'(h);
    end
  end

  assign read_charge_valid = read_issue && read_pick_host;
  assign read_charge_host = host_pick;

  // Arbitrate class writes
  // Reads take the lowest free tracker of a group and writes the highest, so
  // a write shares a group with a read only when two are free.
  assign write_gate = write_allow && !pending_write && aw_room && w_room;
  assign table_write_ok = port_write_valid
      && (read_issue && read_pick_table ? table_two : table_any);
  assign copy_write_own = read_issue && read_pick_copy ? copy_two : copy_any;
  assign copy_write_ok = copy_write_request && (copy_write_own || pool_write_ok);
  assign write_pick_copy = copy_write_ok && (!table_write_ok || last_write_group == GROUP_TABLE);
  assign write_pick_table = table_write_ok && !write_pick_copy;
  assign write_issue = write_gate && (write_pick_copy || write_pick_table);
  assign write_class = write_pick_copy ? copy_high : table_high;
  assign write_on_pool = write_pick_copy && !copy_write_own;
  assign write_borrow = write_issue && write_on_pool;
  assign write_tracker = write_on_pool ? pool_write_tracker
      : TRACKER_W'(POOL) + TRACKER_W'(write_class);
  assign write_caddr = write_pick_copy ? creq[MIGRATE_PORT].caddr : port_write_caddr;
  assign write_data = write_pick_copy ? creq[MIGRATE_PORT].data : port_write_data;

  // Charge copy writes to the host of their page
  assign copy_write_host = slot_host[SLOT_INDEX_W'(creq[MIGRATE_PORT].source[GX_LINE_W+:GX_SLOT_W])];
  assign write_charge_valid = write_issue && (write_pick_copy || port_write_charge_valid);
  assign write_charge_host = write_pick_copy ? copy_write_host : port_write_charge_host;

  // Pick the response to broadcast
  assign r_class = CLASS_W'(r_id - TRACKER_W'(POOL));
  assign b_class = CLASS_W'(b_id - TRACKER_W'(POOL));

  always_comb begin
    b_pick = '0;
    for (int c = CLASS - 1; c >= 0; c--) begin
      if (b_done[c]) begin
        b_pick = CLASS_W'(c);
      end
    end
  end

  // Keep the records of copies on pool trackers
  gx_chan_class_borrow #(
      .CFG(CFG)
  ) u_borrow (
      .clk(clk),
      .rst_n(rst_n),
      .read_borrow(read_borrow),
      .read_tracker(pool_read_tracker),
      .read_source(SOURCE_W'({token_head.slot, token_head.line})),
      .write_borrow(write_borrow),
      .write_tracker(pool_write_tracker),
      .write_kind(creq[MIGRATE_PORT].kind),
      .write_unit(creq[MIGRATE_PORT].unit),
      .write_source(creq[MIGRATE_PORT].source),
      .r_id(r_id),
      .r_kind(borrow_r_kind),
      .r_unit(borrow_r_unit),
      .r_source(borrow_r_source),
      .b_valid(b_valid && b_borrowed),
      .b_id(b_id),
      .b_error(b_error),
      .b_pending(borrow_b_any),
      .b_pick(borrow_b_pick),
      .b_send(send_borrow_b),
      .b_kind(borrow_b_kind),
      .b_unit(borrow_b_unit),
      .b_source(borrow_b_source),
      .b_failed(borrow_b_failed)
  );

  assign b_any = (b_done != '0);
  assign send_r = r_valid;
  assign send_b = !send_r && b_any;
  assign send_borrow_b = !send_r && !b_any && borrow_b_any;
  assign send_drop = !send_r && !send_b && !send_borrow_b && drop_valid;

  // Return pool trackers of copies once their response is sent
  assign borrow_free_valid = (send_r && r_borrowed) || send_borrow_b;
  assign borrow_free_tracker = send_r ? r_id : TRACKER_W'(borrow_b_pick);

  // Update class tracker state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_free <= '1;
      b_done <= '0;
      b_failed <= '0;
      pending_read <= 1'b0;
      pending_write <= 1'b0;
      last_host_group <= GROUP_TABLE;
      last_read_source <= SOURCE_HOST;
      last_write_group <= GROUP_TABLE;
      drop_valid <= 1'b0;
      drop_slot <= '0;
      drop_line <= '0;
      starve_count <= '0;
    end else begin
      for (int c = 0; c < CLASS; c++) begin
        if (read_issue && !read_on_pool && read_class == CLASS_W'(c)) begin
          class_free[c] <= 1'b0;
        end else if (write_issue && !write_on_pool && write_class == CLASS_W'(c)) begin
          class_free[c] <= 1'b0;
        end else if ((send_r && !r_borrowed && r_class == CLASS_W'(c))
            || (send_b && b_pick == CLASS_W'(c))) begin
          class_free[c] <= 1'b1;
        end
        if (b_valid && !b_borrowed && b_class == CLASS_W'(c)) begin
          b_done[c]   <= 1'b1;
          b_failed[c] <= b_error;
        end else if (send_b && b_pick == CLASS_W'(c)) begin
          b_done[c] <= 1'b0;
        end
      end

      if (read_issue) begin
        pending_read <= 1'b1;
        last_read_source <= read_pick_list ? SOURCE_LIST : SOURCE_HOST;
        if (read_pick_host) begin
          last_host_group <= host_pick_copy ? GROUP_COPY : GROUP_TABLE;
        end
      end else if (ar_transfer) begin
        pending_read <= 1'b0;
      end
      if (write_issue) begin
        pending_write <= 1'b1;
        last_write_group <= write_pick_copy ? GROUP_COPY : GROUP_TABLE;
      end else if (aw_transfer) begin
        pending_write <= 1'b0;
      end

      if (token_drop) begin
        drop_valid <= 1'b1;
        drop_slot  <= token_head.slot;
        drop_line  <= token_head.line;
      end else if (send_drop) begin
        drop_valid <= 1'b0;
      end

      // Count cycles a write response waits behind read data
      // Read data cannot wait, so write responses could otherwise starve when
      // the share lets class reads run every cycle.
      if (send_b || send_borrow_b || !(b_any || borrow_b_any)) begin
        starve_count <= '0;
      end else if (starve_count != STARVE_LIMIT) begin
        starve_count <= starve_count + STARVE_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLASS; c++) begin
      if (read_issue && !read_on_pool && read_class == CLASS_W'(c)) begin
        if (read_pick_copy) begin
          class_info[c] <= '{
              kind: GX_CLS_COPY_READ,
              unit: GX_SRC_MIGRATE,
              source: SOURCE_W'({token_head.slot, token_head.line})
          };
        end else begin
          class_info[c] <= '{
              kind: port_read_kind,
              unit: port_read_unit,
              source: port_read_source
          };
        end
      end else if (write_issue && !write_on_pool && write_class == CLASS_W'(c)) begin
        if (write_pick_copy) begin
          class_info[c] <= '{
              kind: creq[MIGRATE_PORT].kind,
              unit: creq[MIGRATE_PORT].unit,
              source: creq[MIGRATE_PORT].source
          };
        end else begin
          class_info[c] <= '{
              kind: port_write_kind,
              unit: port_write_unit,
              source: port_write_source
          };
        end
      end
    end
  end

  // Broadcast the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cres_valid <= 1'b0;
      cres <= '0;
    end else begin
      cres_valid <= send_r || send_b || send_borrow_b || send_drop;
      if (send_r && r_borrowed) begin
        cres.kind   <= borrow_r_kind;
        cres.unit   <= borrow_r_unit;
        cres.source <= borrow_r_source;
        cres.status <= r_error ? GX_CRES_ERROR : GX_CRES_OKAY;
        cres.data   <= r_data;
      end else if (send_r) begin
        cres.kind   <= class_info[r_class].kind;
        cres.unit   <= class_info[r_class].unit;
        cres.source <= class_info[r_class].source;
        cres.status <= r_error ? GX_CRES_ERROR : GX_CRES_OKAY;
        cres.data   <= r_data;
      end else if (send_b) begin
        cres.kind   <= class_info[b_pick].kind;
        cres.unit   <= class_info[b_pick].unit;
        cres.source <= class_info[b_pick].source;
        cres.status <= b_failed[b_pick] ? GX_CRES_ERROR : GX_CRES_OKAY;
        cres.data   <= '0;
      end else if (send_borrow_b) begin
        cres.kind   <= borrow_b_kind;
        cres.unit   <= borrow_b_unit;
        cres.source <= borrow_b_source;
        cres.status <= borrow_b_failed ? GX_CRES_ERROR : GX_CRES_OKAY;
        cres.data   <= '0;
      end else if (send_drop) begin
        cres.kind   <= GX_CLS_COPY_READ;
        cres.unit   <= GX_SRC_MIGRATE;
        cres.source <= SOURCE_W'({drop_slot, drop_line});
        cres.status <= GX_CRES_DROPPED;
        cres.data   <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  a_token_room :
  assert property (@(posedge clk) disable iff (!rst_n) token_push |-> token_ready);

  a_migrate_port_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    creq_valid[MIGRATE_PORT] |-> creq[MIGRATE_PORT].kind == GX_CLS_COPY_WRITE);

  a_read_tracker_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_issue && !read_on_pool |-> class_free[read_class]);

  a_write_tracker_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_issue && !write_on_pool |-> class_free[write_class]
    && !(read_issue && !read_on_pool && read_class == write_class));

  a_borrow_copy_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    (read_borrow |-> read_pick_copy && pool_read_ok)
    and (write_borrow |-> write_pick_copy && pool_write_ok));

  a_borrow_r :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && r_borrowed |-> 32'(r_id) < POOL);

  a_r_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_valid && !r_borrowed |-> 32'(r_id) >= POOL && 32'(r_id) < CFG.trackers
    && !class_free[r_class]);

  a_b_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_valid && !b_borrowed |-> 32'(b_id) >= POOL && 32'(b_id) < CFG.trackers
    && !class_free[b_class] && !b_done[b_class]);

  a_transfer_pending_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_transfer |-> pending_read);

  a_transfer_pending_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_transfer |-> pending_write);

  a_host_tier_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_issue && read_pick_host && host_upper != '0 |-> in_rate[host_pick]);

  a_host_granted :
  assert property (@(posedge clk) disable iff (!rst_n) host_pick_valid |-> host_grant[host_pick]);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {creq_valid, token_push, ar_transfer, aw_transfer, r_valid, b_valid}
  ));
`endif

endmodule

// Remap cache storage

module gx_remap_store
  import gx_pkg::*;
  import gx_remap_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    localparam int unsigned QUEUE_DEPTH = CFG.write_queue_depth
) (
    input logic clk,
    input logic rst_n,

    // Read of one set from the address stage, data the next cycle
    input logic read_enable,
    // verilator lint_off UNUSEDSIGNAL
    // Set numbers are as wide as the largest build.
    input logic [GX_SET_W-1:0] read_set,
    // verilator lint_on UNUSEDSIGNAL
    output logic [CFG.ways-1:0][GX_TLINE_W-1:0] read_tag,
    output logic [CFG.ways-1:0][GX_HOST_W-1:0] read_owner,
    output logic [CFG.ways-1:0] read_locked,
    output gx_tline_t [CFG.ways-1:0] read_line,
    output logic [CFG.ways-1:0] read_valid,
    output logic [CFG.ways-1:0] read_dirty,
    output logic [CFG.ways-1:0] read_pinned,
    output logic [CFG.ways-2:0] read_plru,

    // Change from the translation stage
    // verilator lint_off UNUSEDSIGNAL
    // The new line already holds the changed entry.
    input gx_rchg_t change,
    // verilator lint_on UNUSEDSIGNAL

    // Change that the RAMs, the queue and the flops take in this cycle
    output gx_rchg_t write_change,

    // Lines waiting for the RAM port, oldest first
    output logic [QUEUE_DEPTH-1:0] queue_valid,
    output gx_line_write_t [QUEUE_DEPTH-1:0] queue_line,

    // Drop every line
    input logic invalidate
);

  localparam int unsigned SETS = CFG.sets;
  localparam int unsigned WAYS = CFG.ways;
  localparam int unsigned SET_W = $clog2(CFG.sets);
  localparam int unsigned WAY_W = $clog2(CFG.ways);
  localparam int unsigned TAG_W = GX_TLINE_W - 2 - SET_W + ((CFG.banks == 1) ? 2 : 0);
  localparam int unsigned TAG_ENTRY_W = TAG_W + GX_HOST_W + 1;
  localparam int unsigned LINE_W = $bits(gx_tline_t);
  localparam int unsigned SLOTS = GX_ENTRIES_PER_TLINE;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [GX_HOST_W-1:0] owner;
    logic locked;
  } tag_entry_t;

  logic [SET_W-1:0] read_index;
  logic [SET_W-1:0] write_index;
  logic [WAY_W-1:0] write_way;
  logic line_write;
  logic direct_write;
  gx_line_write_t push_line;
  logic queue_pop;
  gx_line_write_t head;
  logic [SET_W-1:0] head_index;
  logic [WAY_W-1:0] head_way;
  tag_entry_t head_tag;
  logic [SLOTS-1:0] access_write_data;
  logic [SLOTS-1:0] access_write_mask;
  logic [WAYS-2:0] touch_mask;
  logic [WAYS-2:0] touch_value;
  logic [WAYS-1:0] valid_row;
  logic [WAYS-1:0] dirty_row;
  logic [WAYS-1:0] pinned_row;
  logic [WAYS-2:0] plru_row;

  logic [WAYS-1:0] valid_bits[SETS];
  logic [WAYS-1:0] dirty_bits[SETS];
  logic [WAYS-1:0] pinned_bits[SETS];
  logic [WAYS-2:0] plru_bits[SETS];

  if (CFG.sets < 2 || CFG.sets > (1 << GX_SET_W) || (CFG.sets & (CFG.sets - 1)) != 0)
  begin : g_sets_check
    $error("gx_remap_store: sets must be a power of two from 2 to 256");
  end
  if (CFG.ways < 2 || CFG.ways > (1 << GX_WAY_W) || (CFG.ways & (CFG.ways - 1)) != 0)
  begin : g_ways_check
    $error("gx_remap_store: ways must be a power of two from 2 to 8");
  end

  // Register the change before it reaches the RAMs, the queue and the flops
  // The change settles late in the translation stage, and each of its bits
  // drives the queue and the access bits of every way. A read of its set in
  // the next cycle takes it from this register (see gx_remap_lookup).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_change <= '0;
    end else begin
      write_change <= change;
      if (invalidate) begin
        write_change.valid <= 1'b0;
      end
    end
  end

  assign read_index  = read_set[SET_W-1:0];
  assign write_index = write_change.set[SET_W-1:0];
  assign write_way   = write_change.way[WAY_W-1:0];

  // Queue every line change but those of the access bits
  assign line_write  = change_writes_line(write_change);

  always_comb begin
    push_line = '0;
    push_line.set = write_change.set;
    push_line.way = write_change.way;
    push_line.tline = write_change.tline;
    push_line.owner = write_change.owner;
    push_line.locked = write_change.locked;
    push_line.data = write_change.data;
  end

  gx_remap_write_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_write_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(line_write && !direct_write),
      .push_line(push_line),
      .pop(queue_pop),
      .line_valid(queue_valid),
      .lines(queue_line)
  );

  // Write the head of the queue in a cycle without a read
  assign queue_pop = queue_valid[0] && !read_enable;

  // Write the change register's line at once when the queue is empty
  assign direct_write = line_write && !queue_valid[0] && !read_enable;
  assign head = queue_valid[0] ? queue_line[0] : push_line;
  assign head_index = head.set[SET_W-1:0];
  assign head_way = head.way[WAY_W-1:0];
  assign head_tag.tag = TAG_W'(tline_tag(head.tline, SET_W, CFG.banks));
  assign head_tag.owner = head.owner;
  assign head_tag.locked = head.locked;

  // Access bits of the change
  // The translation stage passes the whole new line, so a read that meets
  // the write can take all 16 bits from it.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      access_write_data[slot] = write_change.data[slot].accessed;
    end
  end

  assign access_write_mask = change_access_mask(write_change);

  // Path of the touched way through the replacement tree
  // A node bit of 1 marks its right half as the older one.
  always_comb begin
    int unsigned node;
    logic go_right;
    touch_mask = '0;
    touch_value = '0;
    node = 1;
    for (int level = 0; level < WAY_W; level++) begin
      go_right = write_way[WAY_W-1-level];
      touch_mask[node-1] = 1'b1;
      touch_value[node-1] = !go_right;
      node = 2 * node + (go_right ? 1 : 0);
    end
  end

  // Tag, entry and access bit RAMs, one of each per way
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    logic line_enable;
    logic [SET_W-1:0] line_address;
    logic [SLOTS-1:0] access_write;
    logic access_meet;
    logic access_forward;
    logic [SLOTS-1:0] access_forward_bits;
    tag_entry_t tag_read;
    logic [LINE_W-1:0] entry_read;
    logic [SLOTS-1:0] access_read;

    assign line_enable  = read_enable || ((queue_pop || direct_write) && head_way == WAY_W'(way));
    assign line_address = read_enable ? read_index : head_index;

    gx_ram_1p #(
        .WIDTH(TAG_ENTRY_W),
        .DEPTH(SETS)
    ) u_tag_ram (
        .clk(clk),
        .enable(line_enable),
        .write(!read_enable),
        .address(line_address),
        .write_data(head_tag),
        .read_data(tag_read)
    );

    gx_ram_1p #(
        .WIDTH(LINE_W),
        .DEPTH(SETS)
    ) u_entry_ram (
        .clk(clk),
        .enable(line_enable),
        .write(!read_enable),
        .address(line_address),
        .write_data(head.data),
        .read_data(entry_read)
    );

    // Skip the read of access bits that are written in the same cycle
    // The two-port RAM must never read an address that it writes, so the
    // bits of that way come from the change register instead.
    assign access_write = (write_way == WAY_W'(way)) ? access_write_mask : '0;
    assign access_meet  = read_enable && access_write != '0 && write_index == read_index;

    // Keep each way's bits in flops, 4,096 of them in the large build, as a
    // 16-bit way would fill only a quarter of a 64-bit register file.
    gx_ram_1r1w #(
        .WIDTH(SLOTS),
        .DEPTH(SETS),
        .WRITE_EN_W(SLOTS)
    ) u_access_ram (
        .clk(clk),
        .read_enable(read_enable && !access_meet),
        .read_address(read_index),
        .read_data(access_read),
        .write_enable(access_write),
        .write_address(write_index),
        .write_data(access_write_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        access_forward <= 1'b0;
      end else if (read_enable) begin
        access_forward <= access_meet;
      end
    end

    always_ff @(posedge clk) begin
      if (access_meet) begin
        access_forward_bits <= access_write_data;
      end
    end

    // Merge the access bits into the entries
    always_comb begin
      read_line[way] = gx_tline_t'(entry_read);
      for (int slot = 0; slot < SLOTS; slot++) begin
        read_line[way][slot].accessed =
            access_forward ? access_forward_bits[slot] : access_read[slot];
      end
    end

    assign read_tag[way] = GX_TLINE_W'(tag_read.tag);
    assign read_owner[way] = tag_read.owner;
    assign read_locked[way] = tag_read.locked;
  end

  // Valid, dirty, pin and replacement state in flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < SETS; set++) begin
        valid_bits[set]  <= '0;
        dirty_bits[set]  <= '0;
        pinned_bits[set] <= '0;
        plru_bits[set]   <= '0;
      end
    end else if (invalidate) begin
      for (int set = 0; set < SETS; set++) begin
        valid_bits[set]  <= '0;
        dirty_bits[set]  <= '0;
        pinned_bits[set] <= '0;
        plru_bits[set]   <= '0;
      end
    end else if (write_change.valid) begin
      if (write_change.install) begin
        valid_bits[write_index][write_way]  <= 1'b1;
        dirty_bits[write_index][write_way]  <= write_change.dirty;
        pinned_bits[write_index][write_way] <= write_change.pin;
      end else begin
        if (write_change.dirty) begin
          dirty_bits[write_index][write_way] <= 1'b1;
        end
        if (write_change.unpin) begin
          pinned_bits[write_index][write_way] <= 1'b0;
        end
      end
      if (write_change.touch) begin
        plru_bits[write_index] <= (plru_bits[write_index] & ~touch_mask) | touch_value;
      end
    end
  end

  // Read the flop state of the set, with the write of the same cycle
  always_comb begin
    valid_row  = valid_bits[read_index];
    dirty_row  = dirty_bits[read_index];
    pinned_row = pinned_bits[read_index];
    plru_row   = plru_bits[read_index];
    if (write_change.valid && write_index == read_index) begin
      if (write_change.install) begin
        valid_row[write_way]  = 1'b1;
        dirty_row[write_way]  = write_change.dirty;
        pinned_row[write_way] = write_change.pin;
      end else begin
        if (write_change.dirty) begin
          dirty_row[write_way] = 1'b1;
        end
        if (write_change.unpin) begin
          pinned_row[write_way] = 1'b0;
        end
      end
      if (write_change.touch) begin
        plru_row = (plru_row & ~touch_mask) | touch_value;
      end
    end
  end

  // Read the flop state like the RAMs, one cycle after the address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid  <= '0;
      read_dirty  <= '0;
      read_pinned <= '0;
      read_plru   <= '0;
    end else if (read_enable) begin
      read_valid  <= valid_row;
      read_dirty  <= dirty_row;
      read_pinned <= pinned_row;
      read_plru   <= plru_row;
    end
  end

`ifndef SYNTHESIS
  a_change_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(change.valid));

  a_change_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) change.valid |-> !$isunknown(
      {change.set, change.way, change.install, change.lock, change.entry_write}
  ));

  a_install_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    change.valid && change.install |-> !change.lock && !change.unpin && !change.access_clear);

  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    change.valid && change.access_clear |-> !change.entry_write && !change.access_write);

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(read_enable));

  a_line_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) line_write |-> !$isunknown(
      write_change.data
  ));
`endif

endmodule

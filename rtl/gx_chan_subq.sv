// Channel sub-queue

module gx_chan_subq
  import gx_pkg::*;
#(
    parameter int unsigned DEPTH   = 8,
    parameter int unsigned HASH_W  = 12,
    parameter int unsigned INDEX_W = (DEPTH > 4) ? $clog2(DEPTH - 3) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic     push,
    input gx_xreq_t push_data,
    // Remove the oldest entry, the second oldest, or both
    input logic     pop,
    input logic     pop_next,

    // The two oldest entries and their line hashes, straight from registers
    output logic                  head_valid,
    output gx_xreq_t              head,
    output logic     [HASH_W-1:0] head_hash,
    output logic                  next_valid,
    output gx_xreq_t              next,
    output logic     [HASH_W-1:0] next_hash,

    // Body in the bank's RAM
    // Fetches issued in a cycle land on their RAM ports in the next one. The
    // first fetch takes fetch_port and the second the other port.
    input  logic                   fetch_port,
    output logic     [        1:0] fetch_count,
    output logic     [INDEX_W-1:0] read_index,
    output logic     [INDEX_W-1:0] second_index,
    output logic                   store,
    output logic     [INDEX_W-1:0] write_index,
    input  gx_xreq_t [        1:0] port_data
);

  localparam int unsigned PLACES = (DEPTH > 3) ? 3 : DEPTH;
  localparam int unsigned BODY = (DEPTH > 3) ? DEPTH - 3 : 0;
  localparam int unsigned BODY_COUNT_W = (BODY > 0) ? $clog2(BODY + 1) : 1;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'((BODY > 0) ? BODY - 1 : 0);
  localparam logic [2:0] PLACE_MASK = (PLACES > 2) ? 3'b111 : 3'b011;

  // Places: head, next and one prefetch
  // A pending place waits for a fetch that lands on its RAM port this cycle.
  logic [2:0] valid;
  logic [2:0] pending;
  logic [2:0] pending_port;
  gx_xreq_t entry[3];
  logic [BODY_COUNT_W-1:0] body_count;

  logic [2:0] occupied;
  gx_xreq_t current[3];
  logic [2:0] kept_valid;
  gx_xreq_t kept[3];
  logic [1:0] kept_count;
  logic [1:0] pops;
  logic [1:0] fill;
  logic push_in_place;
  logic [2:0] new_valid;
  logic [2:0] new_pending;
  logic [2:0] new_pending_port;
  logic [2:0] load;
  gx_xreq_t new_entry[3];
  logic head_from_next;
  logic [INDEX_W-1:0] third_index;

  if (DEPTH < 2) begin : g_depth_check
    $error("gx_chan_subq: DEPTH must be at least 2");
  end
  if (BODY > 0 && BODY > (1 << INDEX_W)) begin : g_index_check
    $error("gx_chan_subq: INDEX_W too narrow for the body");
  end

  // Fold a line address for the hazard compare
  // A fold collision only delays a head, because the compare is conservative.
  function automatic logic [HASH_W-1:0] line_hash(input logic [GX_CADDR_W-1:0] caddr);
    logic [HASH_W-1:0] folded;
    folded = '0;
    for (int i = 0; i < GX_CADDR_W; i += HASH_W) begin
      folded ^= HASH_W'(caddr >> i);
    end
    return folded;
  endfunction

  // Take landing fetches into their places
  assign occupied = valid | pending;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      current[i] = pending[i] ? port_data[pending_port[i]] : entry[i];
    end
  end

  // Close the gaps left by the pops
  always_comb begin
    kept = current;
    kept_valid = occupied;
    head_from_next = 1'b0;
    case ({
      pop, pop_next
    })
      2'b10: begin
        kept[0] = current[1];
        kept[1] = current[2];
        kept_valid = {1'b0, occupied[2:1]};
        head_from_next = valid[1];
      end
      2'b01: begin
        kept[1] = current[2];
        kept_valid = {1'b0, occupied[2], occupied[0]};
      end
      2'b11: begin
        kept[0] = current[2];
        kept_valid = {2'b00, occupied[2]};
      end
      default: ;
    endcase
  end

  assign kept_count = 2'(kept_valid[0]) + 2'(kept_valid[1]) + 2'(kept_valid[2]);
  assign pops = 2'(pop) + 2'(pop_next);

  // Fetch one body entry for each pop
  always_comb begin
    fetch_count = '0;
    if (BODY > 0) begin
      if (32'(body_count) >= 32'(pops)) begin
        fetch_count = pops;
      end else begin
        fetch_count = 2'(body_count);
      end
    end
  end

  assign second_index = (read_index == LAST_INDEX) ? '0 : read_index + INDEX_W'(1);
  assign third_index = (second_index == LAST_INDEX) ? '0 : second_index + INDEX_W'(1);

  // Place a push behind the fetches, or store it in the body
  // The place behind a fetch is taken only when that fetch empties the body,
  // so entries keep their order.
  assign fill = kept_count + fetch_count;
  assign push_in_place = push && 32'(body_count) == 32'(fetch_count) && 32'(fill) < PLACES;
  assign store = (BODY > 0) && push && !push_in_place;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      new_valid[i] = 1'b0;
      new_pending[i] = 1'b0;
      new_pending_port[i] = 1'b0;
      new_entry[i] = kept[i];
      load[i] = 1'b0;
      if (kept_valid[i]) begin
        new_valid[i] = 1'b1;
        load[i] = pop || pop_next || pending[i];
      end else if (2'(i) < fill) begin
        new_pending[i] = 1'b1;
        new_pending_port[i] = (2'(i) == kept_count) ? fetch_port : !fetch_port;
      end else if (push_in_place && 2'(i) == fill) begin
        new_valid[i] = 1'b1;
        new_entry[i] = push_data;
        load[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
      pending <= '0;
      pending_port <= '0;
      read_index <= '0;
      write_index <= '0;
      body_count <= '0;
    end else begin
      valid <= new_valid & PLACE_MASK;
      pending <= new_pending & PLACE_MASK;
      pending_port <= new_pending_port;
      if (fetch_count == 2'd2) begin
        read_index <= third_index;
      end else if (fetch_count == 2'd1) begin
        read_index <= second_index;
      end
      if (store) begin
        write_index <= (write_index == LAST_INDEX) ? '0 : write_index + INDEX_W'(1);
      end
      body_count <= body_count + BODY_COUNT_W'(store) - BODY_COUNT_W'(fetch_count);
    end
  end

  // Move the entries
  always_ff @(posedge clk) begin
    for (int i = 0; i < 3; i++) begin
      if (load[i]) begin
        entry[i] <= new_entry[i];
      end
    end
    if (load[0]) begin
      head_hash <= head_from_next ? next_hash : line_hash(new_entry[0].caddr);
    end
    if (load[1]) begin
      next_hash <= line_hash(new_entry[1].caddr);
    end
  end

  assign head_valid = valid[0];
  assign head = entry[0];
  assign next_valid = valid[1];
  assign next = entry[1];

`ifndef SYNTHESIS
  // The bank reserved the space before it appended.
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'($countones(
      occupied
  )) + 32'(body_count) < DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pop |-> head_valid) and (pop_next |-> next_valid));

  a_places_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (occupied[1] |-> occupied[0]) and (occupied[2] |-> occupied[1])
    and ((valid & pending) == '0));

  a_prefetch_behind_next :
  assert property (@(posedge clk) disable iff (!rst_n) valid[2] |-> valid[1] || pending[1]);

  a_body_behind_places :
  assert property (@(posedge clk) disable iff (!rst_n) body_count != '0 |-> occupied == PLACE_MASK);

  a_fetches_land :
  assert property (@(posedge clk) disable iff (!rst_n) 2'($countones(
      pending
  )) == $past(
      fetch_count
  ));

  a_body_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(body_count) <= BODY);

  if (BODY > 0) begin : g_index_checks
    a_index_in_body :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(read_index) < BODY && 32'(write_index) < BODY);

    a_indices_agree :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(write_index) == (32'(read_index) + 32'(body_count)) % BODY);
  end

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop, pop_next}));
`endif

endmodule

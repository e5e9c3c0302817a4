// Channel sub-queue

module gx_chan_subq
  import gx_pkg::*;
#(
    parameter int unsigned DEPTH  = 8,
    parameter int unsigned HASH_W = 12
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
    output logic     [HASH_W-1:0] next_hash
);

  localparam int unsigned BODY = (DEPTH > 2) ? DEPTH - 2 : 1;
  localparam int unsigned BODY_COUNT_W = $clog2(BODY + 1);
  localparam int unsigned BODY_INDEX_W = (BODY > 1) ? $clog2(BODY) : 1;
  localparam logic [BODY_INDEX_W-1:0] LAST_INDEX = BODY_INDEX_W'(BODY - 1);

  gx_xreq_t body[BODY];
  logic [BODY_INDEX_W-1:0] read_index;
  logic [BODY_INDEX_W-1:0] write_index;
  logic [BODY_COUNT_W-1:0] body_count;
  logic [BODY_INDEX_W-1:0] second_index;
  gx_xreq_t body_head;
  gx_xreq_t body_second;
  logic body_valid;
  logic body_two;
  logic shifted_head_valid;
  gx_xreq_t shifted_head;
  logic shifted_head_body;
  logic shifted_next_valid;
  gx_xreq_t shifted_next;
  logic [1:0] body_pops;
  logic body_push;

  if (DEPTH < 2) begin : g_depth_check
    $error("gx_chan_subq: DEPTH must be at least 2");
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

  // Read the two oldest body entries
  assign second_index = (read_index == LAST_INDEX) ? '0 : read_index + BODY_INDEX_W'(1);

  always_comb begin
    body_head   = '0;
    body_second = '0;
    for (int i = 0; i < BODY; i++) begin
      if (read_index == BODY_INDEX_W'(i)) begin
        body_head = body[i];
      end
      if (second_index == BODY_INDEX_W'(i)) begin
        body_second = body[i];
      end
    end
  end

  assign body_valid = (DEPTH > 2) && (body_count != '0);
  assign body_two   = (DEPTH > 3) && (body_count > BODY_COUNT_W'(1));

  // Close the gaps left by the pops from the body
  always_comb begin
    shifted_head_valid = head_valid;
    shifted_head = head;
    shifted_head_body = 1'b0;
    shifted_next_valid = next_valid;
    shifted_next = next;
    body_pops = 2'd0;
    case ({
      pop, pop_next
    })
      2'b10: begin
        shifted_head_valid = next_valid;
        shifted_head = next;
        shifted_next_valid = body_valid;
        shifted_next = body_head;
        body_pops = 2'(body_valid);
      end
      2'b01: begin
        shifted_next_valid = body_valid;
        shifted_next = body_head;
        body_pops = 2'(body_valid);
      end
      2'b11: begin
        shifted_head_valid = body_valid;
        shifted_head = body_head;
        shifted_head_body = 1'b1;
        shifted_next_valid = body_two;
        shifted_next = body_second;
        body_pops = 2'(body_valid) + 2'(body_two);
      end
      default: ;
    endcase
  end

  // Place the new entry in the first free place
  assign body_push = push && shifted_head_valid && shifted_next_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      next_valid  <= 1'b0;
      read_index  <= '0;
      write_index <= '0;
      body_count  <= '0;
    end else begin
      head_valid <= shifted_head_valid || push;
      next_valid <= shifted_next_valid || (push && shifted_head_valid);
      if (body_pops == 2'd2) begin
        read_index <= (second_index == LAST_INDEX) ? '0 : second_index + BODY_INDEX_W'(1);
      end else if (body_pops == 2'd1) begin
        read_index <= second_index;
      end
      if (body_push) begin
        write_index <= (write_index == LAST_INDEX) ? '0 : write_index + BODY_INDEX_W'(1);
      end
      body_count <= body_count + BODY_COUNT_W'(body_push) - BODY_COUNT_W'(body_pops);
    end
  end

  // Move the entries
  always_ff @(posedge clk) begin
    if (push && !shifted_head_valid) begin
      head <= push_data;
      head_hash <= line_hash(push_data.caddr);
    end else if (pop) begin
      head <= shifted_head;
      head_hash <= shifted_head_body ? line_hash(shifted_head.caddr) : next_hash;
    end
    if (push && shifted_head_valid && !shifted_next_valid) begin
      next <= push_data;
      next_hash <= line_hash(push_data.caddr);
    end else if (pop || pop_next) begin
      next <= shifted_next;
      next_hash <= line_hash(shifted_next.caddr);
    end
    for (int i = 0; i < BODY; i++) begin
      if (body_push && write_index == BODY_INDEX_W'(i)) begin
        body[i] <= push_data;
      end
    end
  end

`ifndef SYNTHESIS
  // The bank reserved the space before it appended.
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> !(head_valid && next_valid && 32'(body_count) == DEPTH - 2));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pop |-> head_valid) and (pop_next |-> next_valid));

  a_filled_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (next_valid |-> head_valid) and (body_count != '0 |-> next_valid));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop, pop_next}));
`endif

endmodule

// Remap translation placement

module gx_remap_xlate_place
  import gx_pkg::*;
  import gx_remap_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    // verilator lint_off UNUSEDSIGNAL
    // The unit reads only the base of each tier.
    input gx_regs_t regs,
    // verilator lint_on UNUSEDSIGNAL

    // Operation and its entry
    input logic [GX_LINE_W-1:0] op_line,
    input logic [GX_SLOT_W-1:0] op_slot,
    input gx_tier_e entry_tier,
    input logic [GX_FRAME_W-1:0] entry_frame,
    input logic entry_migrating,
    input logic write,
    input logic page_slot_hit,
    input logic [GX_SLOT_W-1:0] page_slot,

    // Migration state, and the event registered last
    input gx_slot_view_t [CFG.slots-1:0] slot_view,
    input logic mev_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only a token event is bypassed.
    input gx_mev_t mev,
    // verilator lint_on UNUSEDSIGNAL

    // Places of the source, the destination and a token
    output logic pair,
    output logic held,
    output logic [GX_CHAN_W-1:0] source_chan,
    output logic [GX_CADDR_W-1:0] source_caddr,
    output logic [GX_CHAN_W-1:0] dest_chan,
    output logic [GX_CADDR_W-1:0] dest_caddr,
    output logic [GX_CHAN_W-1:0] token_chan,
    output logic [GX_CADDR_W-1:0] token_caddr,

    // Far access of a host request
    output logic far_access,
    output logic [GX_CHAN_W-1:0] far_chan
);

  localparam int unsigned NN = CFG.near_chans;
  localparam int unsigned NF = CFG.far_chans;
  localparam int unsigned SLOT_INDEX_W = (CFG.slots > 1) ? $clog2(CFG.slots) : 1;

  // Index of a slot field, which is as wide as the largest build
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SLOT_INDEX_W-1:0] slot_index(logic [GX_SLOT_W-1:0] slot);
    return slot[SLOT_INDEX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Channel and channel line address of a frame line
  typedef struct packed {
    logic [GX_CHAN_W-1:0]  chan;
    logic [GX_CADDR_W-1:0] caddr;
  } place_t;

  function automatic place_t frame_place(
      gx_tier_e tier, logic [GX_FRAME_W-1:0] frame, logic [GX_LINE_W-1:0] line,
      logic [GX_CPAGE_W-1:0] near_base, logic [GX_CPAGE_W-1:0] far_base);
    place_t place;
    logic [GX_CPAGE_W-1:0] page;
    if (tier == GX_TIER_NEAR) begin
      place.chan = (NN == 2) ? GX_CHAN_W'(frame[0]) : '0;
      page = near_base + (GX_CPAGE_W'(frame) >> ((NN == 2) ? 1 : 0));
    end else begin
      place.chan = GX_CHAN_W'(NN) + ((NF == 2) ? GX_CHAN_W'(frame[0]) : '0);
      page = far_base + (GX_CPAGE_W'(frame) >> ((NF == 2) ? 1 : 0));
    end
    place.caddr = {page, line};
    return place;
  endfunction

  gx_tier_e dest_tier;
  logic [GX_FRAME_W-1:0] dest_frame;
  logic in_slot;
  logic token_bypass;
  logic line_copying;
  logic line_copied;
  place_t source_place;
  place_t dest_place;
  place_t token_place;

  // Read the migration state of the page
  // A token translated in the previous cycle is not yet in the slot view, so
  // the registered event is bypassed.
  always_comb begin
    dest_tier = slot_view[slot_index(page_slot)].dst_tier;
    dest_frame = slot_view[slot_index(page_slot)].dst_frame;
    in_slot = page_slot_hit && slot_view[slot_index(page_slot)].active && entry_migrating;
    token_bypass = mev_valid && mev.kind == GX_MEV_TOKEN && mev.slot == page_slot
        && mev.line == op_line;
    line_copying = slot_view[slot_index(page_slot)].copying[op_line] || token_bypass;
    line_copied = slot_view[slot_index(page_slot)].copied[op_line];
    pair = write && in_slot && (line_copying || line_copied);
    held = pair && !line_copied;
    source_place = frame_place(entry_tier, entry_frame, op_line, regs.near_base, regs.far_base);
    dest_place = frame_place(dest_tier, dest_frame, op_line, regs.near_base, regs.far_base);
    token_place = frame_place(
      slot_view[slot_index(
        op_slot
      )].src_tier,
      slot_view[slot_index(
        op_slot
      )].src_frame,
      op_line,
      regs.near_base,
      regs.far_base
    );
  end

  assign source_chan = source_place.chan;
  assign source_caddr = source_place.caddr;
  assign dest_chan = dest_place.chan;
  assign dest_caddr = dest_place.caddr;
  assign token_chan = token_place.chan;
  assign token_caddr = token_place.caddr;

  // Far access of a host request
  // A mirrored write counts once, on its source frame when that is far.
  always_comb begin
    far_access = entry_tier == GX_TIER_FAR || (pair && dest_tier == GX_TIER_FAR);
    far_chan = ((entry_tier == GX_TIER_FAR) ? source_place.chan : dest_place.chan) - GX_CHAN_W'(NN);
  end

endmodule

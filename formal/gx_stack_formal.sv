// Proof harness of the free-frame stack

module gx_stack_formal
  import gx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free inputs
    input logic       init,
    input logic       stop,
    input logic       push_valid,
    input logic [3:0] push_value,
    input logic       pop_ready
);

  localparam gx_cfg_t CFG = GX_CFG_FORMAL;
  localparam int unsigned POOL_PAGES = 8;
  localparam int unsigned NEAR_FRAMES = 4;

  logic started = 1'b0;
  logic tier_far;
  logic [GX_COUNT_W-1:0] far_frames;
  logic [GX_FRAME_W-1:0] watched;
  logic [GX_COUNT_W-1:0] bump_start;
  logic [GX_COUNT_W-1:0] bump_span;

  // Unit ports
  logic [GX_FRAME_W-1:0] push_frame;
  logic push_room;
  logic pop_valid;
  logic [GX_FRAME_W-1:0] pop_frame;
  logic spill_valid;
  logic [26:0] spill_line;
  logic [GX_DATA_W-1:0] spill_data;
  logic fill_valid;
  logic [26:0] fill_line;
  logic [1:0] fill_tag;
  logic [GX_COUNT_W-1:0] free_count;

  // Environment state
  logic inited;
  logic held;
  logic pop_watched;
  logic push_watched;

  // Start in reset, once
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk) started ? rst_n : !rst_n);

  // Pick the tier, its size and the watched frame
  // None of these registers has a reset, so the proof starts them from every
  // value.
  always_ff @(posedge clk) begin
    tier_far <= tier_far;
    far_frames <= far_frames;
    watched <= watched;
  end

  m_far_frames :
  assume property (@(posedge clk) far_frames >= GX_COUNT_W'(POOL_PAGES)
      && far_frames <= GX_COUNT_W'(POOL_PAGES + 4));

  m_watched_exists :
  assume property (@(posedge clk)
      GX_COUNT_W'(watched) < (tier_far ? far_frames : GX_COUNT_W'(NEAR_FRAMES)));

  // Hand out the unused frames of the tier as table-init does
  assign bump_start = tier_far ? GX_COUNT_W'(POOL_PAGES) : '0;
  assign bump_span = tier_far ? far_frames - GX_COUNT_W'(POOL_PAGES) : GX_COUNT_W'(NEAR_FRAMES);

  // Push frames of the tier that are out of the stack
  // The epoch manager never pushes past the top, because releases stop at the
  // room limit and each migration slot returns at most one frame.
  assign push_frame = GX_FRAME_W'(push_value);
  assign push_watched = push_valid && !init && push_frame == watched;
  assign pop_watched = pop_valid && pop_ready && pop_frame == watched;

  m_push_in_range :
  assume property (@(posedge clk) disable iff (!rst_n)
      !push_valid || GX_COUNT_W'(push_frame) < (tier_far ? far_frames : GX_COUNT_W'(NEAR_FRAMES)));

  m_push_out :
  assume property (@(posedge clk) disable iff (!rst_n) !push_watched || !held);

  m_push_fits :
  assume property (@(posedge clk) disable iff (!rst_n)
      !push_valid || 32'(u_stack.depth) < CFG.stack_top);

  m_init_once :
  assume property (@(posedge clk) disable iff (!rst_n) !(init && inited));

  m_traffic_after_init :
  assume property (@(posedge clk) disable iff (!rst_n) inited || init || !push_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inited <= 1'b0;
      held   <= 1'b0;
    end else if (init) begin
      inited <= 1'b1;
      held   <= watched >= GX_FRAME_W'(bump_start) && GX_COUNT_W'(watched) < bump_start + bump_span;
    end else if (push_watched) begin
      held <= 1'b1;
    end else if (pop_watched) begin
      held <= 1'b0;
    end
  end

  gx_free_stack #(
      .CFG (CFG),
      .LIST(0)
  ) u_stack (
      .clk(clk),
      .rst_n(rst_n),
      .init(init),
      .bump_start(bump_start),
      .bump_span(bump_span),
      .stop(stop),
      .push_valid(push_valid),
      .push_frame(push_frame),
      .push_room(push_room),
      .pop_valid(pop_valid),
      .pop_ready(pop_ready),
      .pop_frame(pop_frame),
      .spill_valid(spill_valid),
      .spill_ready(1'b0),
      .spill_line(spill_line),
      .spill_data(spill_data),
      .fill_valid(fill_valid),
      .fill_ready(1'b0),
      .fill_line(fill_line),
      .fill_tag(fill_tag),
      .lane_valid('0),
      .lane_list('0),
      .lane_error('0),
      .lane_data('0),
      .free_count(free_count)
  );

  // Hand out only frames that are in the stack, each once
  a_pop_inside :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_watched || held);

  a_no_line_moved :
  assert property (@(posedge clk) disable iff (!rst_n) !spill_valid && !fill_valid);

  // Reach a frame handed out a second time after its return
  logic popped_once;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_once <= 1'b0;
    end else if (pop_watched) begin
      popped_once <= 1'b1;
    end
  end

  c_pop_again :
  cover property (@(posedge clk) disable iff (!rst_n) pop_watched && popped_once);

endmodule

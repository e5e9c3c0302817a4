// Remap table init walk

module gx_walker_init
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned BANK = 0,
    localparam int unsigned NN = CFG.near_chans,
    // An init write carries the low bits of its step in the source index,
    // above every buffer index
    localparam int unsigned INIT_TAG_W = GX_SOURCE_W - 3 - GX_BANK_W
) (
    input logic clk,
    input logic rst_n,
    input logic [GX_POOL_PAGE_W:0] pool_pages,

    // Walk
    input  logic init_start,
    output logic init_active,
    output logic init_done,

    // Next line to write
    output logic [GX_TLINE_W-1:0] init_line,
    output logic init_line_valid,
    output logic [INIT_TAG_W-1:0] init_tag,
    output logic init_step_free,
    input logic init_issue,

    // Responses, and the line of a failed write
    input logic [NN-1:0] init_response,
    input logic [NN-1:0][INIT_TAG_W-1:0] response_tag,
    output logic [NN-1:0][GX_TLINE_W-1:0] init_fault_line
);

  localparam int unsigned STEP_W = GX_TLINE_W + 1 - ((CFG.banks == 1) ? 0 : 2);
  localparam int unsigned INIT_TAGS = 1 << INIT_TAG_W;
  localparam int unsigned STEP_HIGH_W = STEP_W - INIT_TAG_W;

  logic [GX_TLINE_W:0] init_lines;
  logic [STEP_W-1:0] init_step;
  logic [GX_TLINE_W:0] init_line_wide;
  logic init_steps_done;
  logic [GX_TLINE_W:0] init_outstanding;
  logic [INIT_TAGS-1:0] init_busy;
  logic [STEP_W-1:0] init_last;
  logic [STEP_HIGH_W-1:0] init_last_high_less;

  // Line of each step
  // Step j of bank b writes table line {j, b ^ j[1:0] ^ j[3:2]}, which is
  // exactly the line of hash b among the four lines of that step.
  if (CFG.banks == 1) begin : g_init_one_bank
    assign init_line_wide  = init_step;
    assign init_steps_done = init_line_wide >= init_lines;
  end else begin : g_init_banks
    assign init_line_wide  = {init_step, GX_BANK_W'(BANK) ^ init_step[1:0] ^ init_step[3:2]};
    assign init_steps_done = {init_step, 2'b00} >= init_lines;
  end

  always_comb begin
    init_line = init_line_wide[GX_TLINE_W-1:0];
    init_line_valid = !init_steps_done && init_line_wide < init_lines;
    init_tag = init_step[INIT_TAG_W-1:0];
    init_step_free = !init_busy[init_tag];
  end

  // Step of a failed init write
  // At most one write per tag is in flight, so the step is the latest one
  // issued with the tag of the response. The top bit of the step lies past
  // every table line.
  always_comb begin
    for (int chan = 0; chan < NN; chan++) begin
      logic [INIT_TAG_W-1:0] tag;
      logic [STEP_W-1:0] step;
      tag = response_tag[chan];
      step = {
        (tag > init_last[INIT_TAG_W-1:0]) ? init_last_high_less : init_last[STEP_W-1:INIT_TAG_W],
        tag
      };
      if (CFG.banks == 1) begin
        init_fault_line[chan] = GX_TLINE_W'(step);
      end else begin
        init_fault_line[chan] = GX_TLINE_W'({step, GX_BANK_W'(BANK) ^ step[1:0] ^ step[3:2]});
      end
    end
  end

  // Init writes in flight, by tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= '0;
    end else if (init_start) begin
      init_busy <= '0;
    end else begin
      for (int tag = 0; tag < INIT_TAGS; tag++) begin
        logic done;
        done = 1'b0;
        for (int chan = 0; chan < NN; chan++) begin
          if (init_response[chan] && response_tag[chan] == INIT_TAG_W'(tag)) begin
            done = 1'b1;
          end
        end
        if (init_issue && init_tag == INIT_TAG_W'(tag)) begin
          init_busy[tag] <= 1'b1;
        end else if (done) begin
          init_busy[tag] <= 1'b0;
        end
      end
    end
  end

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active <= 1'b0;
      init_done <= 1'b0;
      init_lines <= '0;
      init_step <= '0;
      init_outstanding <= '0;
      init_last <= '0;
      init_last_high_less <= '0;
    end else if (init_start) begin
      init_active <= 1'b1;
      init_done <= 1'b0;
      init_lines <= (GX_TLINE_W + 1)'((pool_pages + 30'(15)) >> GX_SLOT_IN_TLINE_W);
      init_step <= '0;
      init_outstanding <= '0;
      init_last <= '0;
      init_last_high_less <= '0;
    end else begin
      if (init_active && !init_steps_done && (init_issue || !init_line_valid)) begin
        init_step <= init_step + STEP_W'(1);
      end
      if (init_issue) begin
        init_last <= init_step;
        init_last_high_less <= init_step[STEP_W-1:INIT_TAG_W] - STEP_HIGH_W'(1);
      end
      init_outstanding <= init_outstanding + (GX_TLINE_W + 1)'(init_issue)
          - (GX_TLINE_W + 1)'($countones(
          init_response
      ));
      if (init_active && init_steps_done && init_outstanding == '0 && !init_issue) begin
        init_active <= 1'b0;
        init_done   <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_init_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_response != '0 |-> init_outstanding != '0);

  for (genvar chan = 0; chan < NN; chan++) begin : g_init_checks
    a_init_tag_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      init_response[chan] |-> init_busy[response_tag[chan]]);
  end

  a_init_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) init_issue |-> !init_busy[init_tag]);
`endif

endmodule

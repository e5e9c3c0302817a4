// Class share checker

module gx_tb_class_check
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_regs_pkg::*;
#(
    parameter int unsigned CHANNELS = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input gx_axi_req_t [CHANNELS-1:0] axi_req,
    input gx_axi_rsp_t [CHANNELS-1:0] axi_rsp,
    input logic        [        15:0] paddr,
    input logic                       psel,
    input logic                       penable,
    input logic                       pwrite,
    input logic        [        31:0] pwdata,
    input logic        [         3:0] pstrb,
    input logic                       pready
);

  localparam logic [3:0] CLASS_QOS = 4'd1;
  localparam int unsigned SHARE_MASK = 32'h1FFF;
  localparam int unsigned REPORTS_PER_QUEUE = 4;

  // Off on the loopback stand-in, whose IDs are host tags
  bit enabled = !TB_LOOPBACK;

  longint unsigned now;
  logic [31:0] share_register = CLASS_SHARE_RESET;

  // Edges of the class transfers of the last window, by channel and direction (0 read, 1 write)
  longint unsigned times[CHANNELS][2][$];
  longint unsigned transfers[CHANNELS][2];
  int unsigned peak[CHANNELS][2];
  int unsigned excess[CHANNELS][2];

  function automatic string direction_name(int unsigned direction);
    return direction == 0 ? "reads" : "writes";
  endfunction

  // Count one class transfer and check its window against the share history of the model
  function automatic void count(int unsigned channel, int unsigned direction);
    int unsigned limit;
    int unsigned held;
    transfers[channel][direction]++;
    times[channel][direction].push_back(now);
    while (times[channel][direction][0] + longint'(CLASS_WINDOW) <= now) begin
      void'(times[channel][direction].pop_front());
    end
    held  = times[channel][direction].size();
    limit = model.class_window_limit(now);
    if (held > peak[channel][direction]) peak[channel][direction] = held;
    if (held > limit) begin
      excess[channel][direction]++;
      if (excess[channel][direction] <= REPORTS_PER_QUEUE) begin
        fail($sformatf(
             "channel %0d: %0d class %s in the %0d cycles to %0d, limit %0d",
             channel,
             held,
             direction_name(
                 direction
             ),
             CLASS_WINDOW,
             now,
             limit
             ));
      end
    end else begin
      passed++;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_register = CLASS_SHARE_RESET;
      if (model != null) model.on_share_reset(now);
      for (int channel = 0; channel < CHANNELS; channel++) begin
        for (int direction = 0; direction < 2; direction++) times[channel][direction].delete();
      end
    end else begin
      now++;

      // Follow CLASS_SHARE writes, byte lanes included
      if (psel && penable && pready && pwrite && paddr == CLASS_SHARE) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (pstrb[lane]) share_register[lane*8+:8] = pwdata[lane*8+:8];
        end
        share_register &= SHARE_MASK;
        if (model != null) model.on_class_share(now, share_register);
      end

      if (enabled && model != null) begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          if (axi_req[channel].ar_valid === 1'b1 && axi_rsp[channel].ar_ready === 1'b1 &&
              axi_req[channel].ar.qos == CLASS_QOS) begin
            count(channel, 0);
          end
          if (axi_req[channel].aw_valid === 1'b1 && axi_rsp[channel].aw_ready === 1'b1 &&
              axi_req[channel].aw.qos == CLASS_QOS) begin
            count(channel, 1);
          end
        end
      end
    end
  end

  // Print the busiest window of each channel and direction
  function automatic void report();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int direction = 0; direction < 2; direction++) begin
        if (transfers[channel][direction] == 0) continue;
        note($sformatf(
             "class %s on channel %0d: %0d, at most %0d in one window%s",
             direction_name(
                 direction
             ),
             channel,
             transfers[channel][direction],
             peak[channel][direction],
             excess[channel][direction] > 0 ? $sformatf(
                 ", %0d over the limit", excess[channel][direction]
             ) : ""
             ));
      end
    end
  endfunction

endmodule

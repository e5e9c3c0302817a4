// Channel AXI4 manager port

module gx_chan_axi
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter type axi_req_t = gx_axi_req_t,
    parameter type axi_rsp_t = gx_axi_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Read addresses
    input  logic                             ar_push,
    input  logic                             ar_class,
    input  logic [gx_log2(CFG.trackers)-1:0] ar_id,
    input  logic [           GX_CADDR_W-1:0] ar_caddr,
    output logic                             ar_room,

    // Write addresses with class data, or a host whose data comes next cycle
    input  logic                                  aw_push,
    input  logic      [gx_log2(CFG.trackers)-1:0] aw_id,
    input  logic      [           GX_CADDR_W-1:0] aw_caddr,
    input  logic                                  aw_class,
    input  logic      [            GX_DATA_W-1:0] aw_class_data,
    input  logic      [   gx_log2(CFG.hosts)-1:0] aw_host,
    input  gx_wdata_t [            CFG.hosts-1:0] wdb_read_data,
    output logic                                  aw_room,
    output logic                                  w_room,

    // Class transfers accepted by the subordinate
    output logic ar_class_transfer,
    output logic aw_class_transfer,

    // Registered responses
    output logic                             r_valid,
    output logic [gx_log2(CFG.trackers)-1:0] r_id,
    output logic                             r_error,
    output logic [            GX_DATA_W-1:0] r_data,
    output logic                             b_valid,
    output logic [gx_log2(CFG.trackers)-1:0] b_id,
    output logic                             b_error,

    output axi_req_t axi_req,
    input  axi_rsp_t axi_rsp
);

  localparam int unsigned HOST_W = gx_log2(CFG.hosts);
  localparam int unsigned TRACKER_W = gx_log2(CFG.trackers);
  localparam int unsigned POOL = CFG.trackers - CFG.table_trackers - CFG.copy_trackers;
  localparam int unsigned AX_DEPTH = 2;
  localparam int unsigned AX_COUNT_W = $clog2(AX_DEPTH + 1);
  // The W queue holds four lines more than the AW queue, so that addresses
  // keep issuing while the subordinate takes data more slowly than addresses.
  localparam int unsigned W_DEPTH = AX_DEPTH + 4;
  localparam int unsigned W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam logic [3:0] AXI_CACHE_NONE = 4'b0000;
  localparam logic [3:0] AXI_QOS_HOST = 4'd0;
  localparam logic [3:0] AXI_QOS_CLASS = 4'd1;

  typedef struct packed {
    logic                  class_traffic;
    logic [TRACKER_W-1:0]  id;
    logic [GX_CADDR_W-1:0] caddr;
  } ax_entry_t;

  logic [AX_COUNT_W-1:0] ar_count;
  logic [AX_COUNT_W-1:0] aw_count;
  logic ar_valid;
  ax_entry_t ar_head;
  logic aw_valid;
  ax_entry_t aw_head;
  logic w_stage_valid;
  logic w_stage_class;
  logic [HOST_W-1:0] w_stage_host;
  logic [GX_DATA_W-1:0] w_stage_data;
  gx_axi_w_t w_push_entry;
  logic w_push_ready;
  logic w_valid;
  gx_axi_w_t w_head;
  logic [W_COUNT_W-1:0] w_count;
  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic response_ready;

  // Queue addresses
  gx_fifo #(
      .T(ax_entry_t),
      .DEPTH(AX_DEPTH)
  ) u_ar_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(ar_push),
      .push_ready(ar_room),
      .push_data('{class_traffic: ar_class, id: ar_id, caddr: ar_caddr}),
      .pop_valid(ar_valid),
      .pop_ready(axi_rsp.ar_ready),
      .pop_data(ar_head),
      .count(ar_count)
  );

  gx_fifo #(
      .T(ax_entry_t),
      .DEPTH(AX_DEPTH)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(aw_push),
      .push_ready(aw_room),
      .push_data('{class_traffic: aw_class, id: aw_id, caddr: aw_caddr}),
      .pop_valid(aw_valid),
      .pop_ready(axi_rsp.aw_ready),
      .pop_data(aw_head),
      .count(aw_count)
  );

  // Stage write data for one cycle
  // Host data arrives from the write-data buffer the cycle after the grant,
  // so class data waits one cycle as well and W stays in address order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_stage_valid <= 1'b0;
      w_stage_class <= 1'b0;
      w_stage_host  <= '0;
    end else begin
      w_stage_valid <= aw_push;
      w_stage_class <= aw_class;
      w_stage_host  <= aw_host;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_push && aw_class) begin
      w_stage_data <= aw_class_data;
    end
  end

  assign w_push_entry = w_stage_class ?
      '{data: w_stage_data, strb: '1, last: 1'b1}
      : '{
          data: wdb_read_data[w_stage_host].data,
          strb: wdb_read_data[w_stage_host].strb,
          last: 1'b1
      };
  assign w_room = (32'(w_count) + 32'(w_stage_valid) < W_DEPTH);

  gx_fifo #(
      .T(gx_axi_w_t),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(w_stage_valid),
      .push_ready(w_push_ready),
      .push_data(w_push_entry),
      .pop_valid(w_valid),
      .pop_ready(w_fire),
      .pop_data(w_head),
      .count(w_count)
  );

  // Offer each W as soon as its data is queued
  // A subordinate may wait for WVALID before it raises AWREADY, so W never
  // waits for its address handshake. W keeps the order of the addresses.
  assign ar_fire = ar_valid && axi_rsp.ar_ready;
  assign aw_fire = aw_valid && axi_rsp.aw_ready;
  assign w_fire = w_valid && axi_rsp.w_ready;
  assign ar_class_transfer = ar_fire && ar_head.class_traffic;
  assign aw_class_transfer = aw_fire && aw_head.class_traffic;

  // Drive the manager port
  always_comb begin
    axi_req = '0;
    axi_req.ar_valid = ar_valid;
    axi_req.ar.id = GX_AXI_ID_W'(ar_head.id);
    axi_req.ar.addr = {ar_head.caddr, GX_LINE_OFFSET_W'(0)};
    axi_req.ar.len = 8'd0;
    axi_req.ar.size = GX_AXI_SIZE_64B;
    axi_req.ar.burst = GX_AXI_BURST_INCR;
    axi_req.ar.cache = AXI_CACHE_NONE;
    axi_req.ar.qos = ar_head.class_traffic ? AXI_QOS_CLASS : AXI_QOS_HOST;
    axi_req.aw_valid = aw_valid;
    axi_req.aw.id = GX_AXI_ID_W'(aw_head.id);
    axi_req.aw.addr = {aw_head.caddr, GX_LINE_OFFSET_W'(0)};
    axi_req.aw.len = 8'd0;
    axi_req.aw.size = GX_AXI_SIZE_64B;
    axi_req.aw.burst = GX_AXI_BURST_INCR;
    axi_req.aw.cache = AXI_CACHE_NONE;
    axi_req.aw.qos = aw_head.class_traffic ? AXI_QOS_CLASS : AXI_QOS_HOST;
    axi_req.w_valid = w_valid;
    axi_req.w = w_head;
    axi_req.r_ready = response_ready;
    axi_req.b_ready = response_ready;
  end

  // Register responses
  // Ready stays low in reset and in the first cycle after it, so no beat
  // left over from before the reset is taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_ready <= 1'b0;
      r_valid <= 1'b0;
      b_valid <= 1'b0;
      r_id <= '0;
      r_error <= 1'b0;
      b_id <= '0;
      b_error <= 1'b0;
    end else begin
      response_ready <= 1'b1;
      r_valid <= axi_rsp.r_valid && response_ready;
      b_valid <= axi_rsp.b_valid && response_ready;
      if (axi_rsp.r_valid && response_ready) begin
        r_id <= TRACKER_W'(axi_rsp.r.id);
        r_error <= axi_rsp.r.resp[1];
      end
      if (axi_rsp.b_valid && response_ready) begin
        b_id <= TRACKER_W'(axi_rsp.b.id);
        b_error <= axi_rsp.b.resp[1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axi_rsp.r_valid && response_ready) begin
      r_data <= axi_rsp.r.data;
    end
  end

`ifndef SYNTHESIS
  a_class_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ar_push && 32'(ar_id) >= POOL |-> ar_class) and (aw_push && 32'(aw_id) >= POOL |-> aw_class));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.ar_valid && !axi_rsp.ar_ready |=> axi_req.ar_valid && $stable(
      axi_req.ar
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.aw_valid && !axi_rsp.aw_ready |=> axi_req.aw_valid && $stable(
      axi_req.aw
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.w_valid && !axi_rsp.w_ready |=> axi_req.w_valid && $stable(
      axi_req.w
  ));

  a_w_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) w_stage_valid |-> w_push_ready);

  a_ar_room :
  assert property (@(posedge clk) disable iff (!rst_n) ar_push |-> ar_room);

  a_aw_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_push |-> aw_room && w_room);

  a_response_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_rsp.r_valid && axi_req.r_ready |-> 32'(axi_rsp.r.id) < CFG.trackers);

  a_response_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_rsp.r_valid && axi_req.r_ready |-> axi_rsp.r.last);

  c_ar_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(ar_count) == AX_DEPTH);

  c_aw_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(aw_count) == AX_DEPTH);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        ar_push,
        aw_push,
        axi_rsp.ar_ready,
        axi_rsp.aw_ready,
        axi_rsp.w_ready,
        axi_rsp.r_valid,
        axi_rsp.b_valid
      }
  ));
`endif

endmodule

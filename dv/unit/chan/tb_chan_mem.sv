// Behavioural AXI4 memory for the channel testbench

module tb_chan_mem
  import gx_pkg::*;
  import tb_chan_pkg::*;
#(
    parameter int unsigned MAX_OUTSTANDING = 256,
    parameter logic [63:0] SEED = 64'h1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  gx_axi_req_t axi_req,
    output gx_axi_rsp_t axi_rsp,

    // Settings from the test
    input int unsigned latency_min,
    input int unsigned latency_max,
    input int unsigned b_delay_max,
    input int unsigned ready_percent,
    input caddr_t      poison_mask,
    input caddr_t      poison_match,
    input logic        poison_enable,
    // Raise AWREADY only while a W beat waits for its address
    input logic        aw_after_w,
    // Offer no new response while set
    input logic        hold_responses,

    output int unsigned errors,
    output int unsigned outstanding
);

  typedef struct packed {
    logic [GX_AXI_ID_W-1:0] id;
    caddr_t caddr;
    logic [31:0] sample_time;
    logic [31:0] response_time;
    logic sampled;
    logic failed;
    line_t data;
  } read_t;

  typedef struct packed {
    logic [GX_AXI_ID_W-1:0] id;
    caddr_t caddr;
  } address_t;

  typedef struct packed {
    line_t data;
    strb_t strb;
  } data_t;

  typedef struct packed {
    logic [GX_AXI_ID_W-1:0] id;
    caddr_t caddr;
    logic [31:0] apply_time;
    logic [31:0] response_time;
    logic applied;
    logic failed;
    line_t data;
    strb_t strb;
  } write_t;

  // Addresses and data beats held apart, as in a subordinate with small
  // write buffers
  localparam int unsigned AW_WAITING_MAX = 4;
  localparam int unsigned W_WAITING_MAX = 4;

  line_t memory[caddr_t];
  read_t reads[$];
  write_t writes[$];
  address_t aw_waiting[$];
  data_t w_waiting[$];
  logic [31:0] now;
  logic [63:0] rng;

  function automatic int unsigned draw(int unsigned low, int unsigned high);
    rng = mix64(rng);
    return (high <= low) ? low : low + int'(rng[31:0] % (high - low + 1));
  endfunction

  function automatic logic poisoned(caddr_t caddr);
    return poison_enable && ((caddr & poison_mask) == poison_match);
  endfunction

  function automatic line_t load(caddr_t caddr);
    return memory.exists(caddr) ? memory[caddr] : initial_line(caddr);
  endfunction

  function automatic logic id_busy(logic [GX_AXI_ID_W-1:0] id);
    foreach (reads[i]) begin
      if (reads[i].id == id) begin
        return 1'b1;
      end
    end
    foreach (writes[i]) begin
      if (writes[i].id == id) begin
        return 1'b1;
      end
    end
    foreach (aw_waiting[i]) begin
      if (aw_waiting[i].id == id) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic complain(string text);
    errors++;
    $display("%0t ERROR memory: %s", $time, text);
  endtask

  // Check one address beat
  task automatic check_ax(gx_axi_ax_t ax, string name);
    if (ax.len != 8'd0 || ax.size != GX_AXI_SIZE_64B || ax.burst != GX_AXI_BURST_INCR) begin
      complain($sformatf("%s burst len %0d size %0d burst %0d", name, ax.len, ax.size, ax.burst));
    end
    if (ax.addr[GX_LINE_OFFSET_W-1:0] != '0) begin
      complain($sformatf("%s address %h not line aligned", name, ax.addr));
    end
    if (id_busy(ax.id)) begin
      complain($sformatf("%s id %0d already outstanding", name, ax.id));
    end
  endtask

  initial begin
    errors = 0;
    rng = SEED;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      aw_waiting.delete();
      w_waiting.delete();
      memory.delete();
      now <= '0;
      axi_rsp <= '0;
      outstanding <= 0;
    end else begin
      logic r_busy;
      logic b_busy;
      int   pick;
      int   count;

      // Take address and data beats
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        read_t read;
        int unsigned latency;
        check_ax(axi_req.ar, "AR");
        latency = draw(latency_min, latency_max);
        read = '0;
        read.id = axi_req.ar.id;
        read.caddr = axi_req.ar.addr[GX_AXI_ADDR_W-1:GX_LINE_OFFSET_W];
        read.sample_time = now + 32'(draw(1, latency));
        read.response_time = now + 32'(latency);
        read.failed = poisoned(read.caddr);
        reads.push_back(read);
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        check_ax(axi_req.aw, "AW");
        aw_waiting.push_back('{id: axi_req.aw.id, caddr: axi_req.aw.addr[GX_AXI_ADDR_W-1:6]});
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (!axi_req.w.last) begin
          complain("W without last");
        end
        w_waiting.push_back('{data: axi_req.w.data, strb: axi_req.w.strb});
      end

      // Pair addresses and data in their order
      while (aw_waiting.size() != 0 && w_waiting.size() != 0) begin
        write_t write;
        int unsigned latency;
        address_t address;
        data_t beat;
        address = aw_waiting.pop_front();
        beat = w_waiting.pop_front();
        latency = draw(latency_min, latency_max);
        write = '0;
        write.id = address.id;
        write.caddr = address.caddr;
        write.apply_time = now + 32'(draw(1, latency));
        write.response_time = write.apply_time + 32'(draw(0, b_delay_max));
        write.failed = poisoned(address.caddr);
        write.data = beat.data;
        write.strb = beat.strb;
        writes.push_back(write);
      end

      // Retire accepted responses
      r_busy = axi_rsp.r_valid && !axi_req.r_ready;
      b_busy = axi_rsp.b_valid && !axi_req.b_ready;
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        foreach (reads[i]) begin
          if (reads[i].id == axi_rsp.r.id) begin
            reads.delete(i);
            break;
          end
        end
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        foreach (writes[i]) begin
          if (writes[i].id == axi_rsp.b.id) begin
            writes.delete(i);
            break;
          end
        end
      end

      now <= now + 32'd1;

      // Apply writes and sample reads when their time comes
      // Reads and writes keep their own clocks, so a read may pass an
      // earlier write to the same line and a write may pass an earlier read.
      foreach (writes[i]) begin
        if (!writes[i].applied && writes[i].apply_time <= now) begin
          writes[i].applied = 1'b1;
          if (!writes[i].failed) begin
            memory[writes[i].caddr] =
                merge_line(load(writes[i].caddr), writes[i].data, writes[i].strb);
          end
        end
      end
      foreach (reads[i]) begin
        if (!reads[i].sampled && reads[i].sample_time <= now) begin
          reads[i].sampled = 1'b1;
          reads[i].data = load(reads[i].caddr);
        end
      end

      // Offer one read response, picked at random among the due ones
      if (!r_busy && hold_responses) begin
        axi_rsp.r_valid <= 1'b0;
      end else if (!r_busy) begin
        count = 0;
        pick  = -1;
        foreach (reads[i]) begin
          if (reads[i].sampled && reads[i].response_time <= now
              && !(axi_rsp.r_valid && reads[i].id == axi_rsp.r.id)) begin
            count++;
            if (draw(1, count) == 1) begin
              pick = i;
            end
          end
        end
        if (pick >= 0) begin
          axi_rsp.r_valid <= 1'b1;
          axi_rsp.r.id <= reads[pick].id;
          axi_rsp.r.data <= reads[pick].data;
          axi_rsp.r.resp <= reads[pick].failed ? GX_AXI_RESP_SLVERR : GX_AXI_RESP_OKAY;
          axi_rsp.r.last <= 1'b1;
        end else begin
          axi_rsp.r_valid <= 1'b0;
        end
      end

      // Offer one write response
      if (!b_busy && hold_responses) begin
        axi_rsp.b_valid <= 1'b0;
      end else if (!b_busy) begin
        count = 0;
        pick  = -1;
        foreach (writes[i]) begin
          if (writes[i].applied && writes[i].response_time <= now
              && !(axi_rsp.b_valid && writes[i].id == axi_rsp.b.id)) begin
            count++;
            if (draw(1, count) == 1) begin
              pick = i;
            end
          end
        end
        if (pick >= 0) begin
          axi_rsp.b_valid <= 1'b1;
          axi_rsp.b.id <= writes[pick].id;
          axi_rsp.b.resp <= writes[pick].failed ? GX_AXI_RESP_SLVERR : GX_AXI_RESP_OKAY;
        end else begin
          axi_rsp.b_valid <= 1'b0;
        end
      end

      // Accept new beats while below the outstanding limit
      outstanding <= reads.size() + writes.size() + aw_waiting.size();
      axi_rsp.ar_ready <= (reads.size() + writes.size() + aw_waiting.size() < MAX_OUTSTANDING)
          && (draw(
          1, 100
      ) <= ready_percent);
      axi_rsp.aw_ready <= (reads.size() + writes.size() + aw_waiting.size() < MAX_OUTSTANDING)
          && (aw_waiting.size() < AW_WAITING_MAX)
          && (!aw_after_w || w_waiting.size() > aw_waiting.size()) && (draw(
          1, 100
      ) <= ready_percent);
      axi_rsp.w_ready <= (w_waiting.size() < W_WAITING_MAX) && (draw(1, 100) <= ready_percent);
    end
  end

endmodule

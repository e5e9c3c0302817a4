// Cold scanner stand-in

module gx_control_scanner
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input  logic                           clk,
    input  logic                           rst_n,
    output logic           [CFG.hosts-1:0] cold_valid,
    output gx_cold_entry_t [CFG.hosts-1:0] cold_head,
    input  logic           [CFG.hosts-1:0] cold_take
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned LIST_DEPTH = 16;

  // Lists in arrival order, and takes made without a head shown
  gx_cold_entry_t lists[HOSTS][$];
  int unsigned bad_takes;
  bit rested[HOSTS];

  initial begin
    bad_takes = 0;
    for (int host = 0; host < HOSTS; host++) begin
      rested[host] = 1'b0;
    end
  end

  // Highest count first, the oldest of equal counts
  function automatic int head_index(int unsigned host);
    int best;
    best = -1;
    for (int index = 0; index < lists[host].size(); index++) begin
      if (best < 0 || lists[host][index].cold_sweeps > lists[host][best].cold_sweeps) begin
        best = index;
      end
    end
    return best;
  endfunction

  // Add a candidate, when the list has room
  task automatic push(input int unsigned host, input logic [GX_POOL_PAGE_W-1:0] page,
                      input int unsigned sweeps);
    gx_cold_entry_t entry;
    entry.page = page;
    entry.cold_sweeps = GX_COLD_W'(sweeps);
    if (lists[host].size() < LIST_DEPTH) begin
      lists[host].push_back(entry);
    end
  endtask

  task automatic clear();
    for (int host = 0; host < HOSTS; host++) begin
      lists[host].delete();
    end
  endtask

  // Take the head
  always @(posedge clk) begin
    if (rst_n) begin
      for (int host = 0; host < HOSTS; host++) begin
        if (cold_take[host]) begin
          int index;
          index = head_index(host);
          if (!cold_valid[host] || index < 0) begin
            bad_takes++;
          end else begin
            lists[host].delete(index);
          end
          rested[host] = 1'b1;
        end
      end
    end
  end

  // A host shows no head in the cycle after a take
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cold_valid <= '0;
      cold_head  <= '0;
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        int index;
        index = head_index(host);
        cold_valid[host] <= !rested[host] && index >= 0;
        cold_head[host]  <= (index >= 0) ? lists[host][index] : '0;
        rested[host] = 1'b0;
      end
    end
  end

endmodule

// Channel testbench helpers

package tb_chan_pkg;
  import gx_pkg::*;

  typedef logic [GX_CADDR_W-1:0] caddr_t;
  typedef logic [GX_DATA_W-1:0] line_t;
  typedef logic [GX_STRB_W-1:0] strb_t;

  // Address regions of the testbench
  localparam logic [2:0] REGION_HOST = 3'd1;
  localparam logic [2:0] REGION_CLASS = 3'd2;
  localparam logic [2:0] REGION_DEST = 3'd3;

  // Lay out a line as region, host, page and line in page
  function automatic caddr_t host_line(int unsigned host, int unsigned page, int unsigned line);
    return {8'd0, REGION_HOST, 3'(host), 18'(page), 6'(line)};
  endfunction

  function automatic caddr_t dest_line(int unsigned host, int unsigned page, int unsigned line);
    return {8'd0, REGION_DEST, 3'(host), 18'(page), 6'(line)};
  endfunction

  function automatic caddr_t class_line(int unsigned index);
    return {8'd0, REGION_CLASS, 27'(index)};
  endfunction

  function automatic int unsigned region_of(caddr_t caddr);
    return int'(caddr[29:27]);
  endfunction

  function automatic int unsigned host_of(caddr_t caddr);
    return int'(caddr[26:24]);
  endfunction

  // Every line of a page lands in one bank, as in the block
  function automatic int unsigned bank_of(caddr_t caddr, int unsigned banks);
    logic [1:0] hashed;
    hashed = caddr[7:6] ^ caddr[9:8] ^ caddr[11:10];
    return (banks == 1) ? 0 : int'(hashed) % banks;
  endfunction

  // Contents of a line never written
  function automatic line_t initial_line(caddr_t caddr);
    line_t value;
    for (int i = 0; i < GX_DATA_W / 32; i++) begin
      value[i*32+:32] = caddr[31:0] ^ (32'(i) * 32'h9e37_79b9) ^ {26'd0, caddr[37:32]};
    end
    return value;
  endfunction

  function automatic line_t merge_line(line_t old_value, line_t data, strb_t strb);
    line_t value;
    value = old_value;
    for (int i = 0; i < GX_STRB_W; i++) begin
      if (strb[i]) begin
        value[i*8+:8] = data[i*8+:8];
      end
    end
    return value;
  endfunction

  // Splitmix step for the testbench generators
  function automatic logic [63:0] mix64(logic [63:0] state);
    logic [63:0] z;
    z = state + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

endpackage

// Single-port SRAM macro model

module gx_tb_sram #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned BITS  = 32
) (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [$clog2(WORDS)-1:0] addr_in,
    input logic [BITS-1:0] wd_in,
    output logic [BITS-1:0] rd_out
);

  logic [BITS-1:0] memory[WORDS];

  // Write the whole word
  // An unknown control spoils the whole array, as in the PDK's own models.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      for (int word = 0; word < WORDS; word++) begin
        memory[word] <= 'x;
      end
    end else if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
  end

  // Read, or leave the output unknown on writes and idle cycles
  always_ff @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

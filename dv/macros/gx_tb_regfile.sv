// Register file macro model

module gx_tb_regfile #(
    parameter int unsigned WORDS = 128,
    parameter int unsigned BITS  = 64
) (
    input logic rclk,
    input logic wclk,
    input logic ren_in,
    input logic [$clog2(WORDS)-1:0] raddr_in,
    output logic [BITS-1:0] rdata_out,
    input logic wen_in,
    input logic [$clog2(WORDS)-1:0] waddr_in,
    input logic [BITS-1:0] wdata_in,
    input logic [BITS-1:0] wmask_in
);

  logic [BITS-1:0] memory[WORDS];

  // Write the bits under the mask
  // An unknown enable or address spoils the whole array, as in the PDK's own
  // models.
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < WORDS; word++) begin
        memory[word] <= 'x;
      end
    end else if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read, or leave the output unknown
  // The Liberty model says nothing of the output between reads, nor of a read
  // of the word being written, so both give x here. The two clocks are one net
  // in this design, which lets the read see the write inputs of the same edge.
  always_ff @(posedge rclk) begin
    if (ren_in !== 1'b1 || $isunknown(raddr_in)) begin
      rdata_out <= 'x;
    end else if (wen_in !== 1'b0 && waddr_in == raddr_in) begin
      rdata_out <= memory[raddr_in] ^ (wmask_in & 'x);
    end else begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule

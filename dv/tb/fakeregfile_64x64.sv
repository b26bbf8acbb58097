// =============================================================================
// fakeregfile_64x64.sv
// Behavioural model of the 64 x 64 register-file macro
// =============================================================================

module fakeregfile_64x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 5:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 5:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);

  logic [63:0] mem [64];

  // Unknown write controls spoil the whole array
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < 64; word++) mem[word] <= 'x;
    end else if (wen_in) begin
      for (int b = 0; b < 64; b++) begin
        if (wmask_in[b]) mem[waddr_in][b] <= wdata_in[b];
      end
    end
  end

  // Read data is valid only in the cycle after a read, and a read of the
  // word written at the same edge is unknown
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= (wen_in && waddr_in == raddr_in) ? 'x : mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule

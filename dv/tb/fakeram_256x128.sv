// =============================================================================
// fakeram_256x128.sv
// Behavioural model of the 256 x 128 RAM macro
// =============================================================================

module fakeram_256x128 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [  7:0] addr_in,
  input  logic [127:0] wd_in,
  output logic [127:0] rd_out
);

  logic [127:0] mem [256];

  // Read data is valid only in the cycle after a read. It turns X after a
  // write or an idle cycle, so logic that relies on a held value fails here.
  // Unknown controls or a write to an unknown address spoil the whole array.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown(we_in))
        || (ce_in && we_in && $isunknown(addr_in))) begin
      for (int word = 0; word < 256; word++) mem[word] <= 'x;
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out       <= 'x;
    end else if (ce_in) begin
      rd_out <= $isunknown(addr_in) ? 'x : mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

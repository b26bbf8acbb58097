// =============================================================================
// bgw_ram_sp.sv
// Single-port RAM wrapper, one-cycle read latency
// =============================================================================

module bgw_ram_sp #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef BGW_RAM_MACRO
  // ---------------------------------------------------------------------------
  // Platform macro
  // ---------------------------------------------------------------------------
  // Synthesis defines BGW_RAM_MACRO. Arrays above 4,096 bits that fit one
  // 256 x 128 macro go there, and the unused bits are tied off.
  localparam int unsigned MacroWords = 256;
  localparam int unsigned MacroWidth = 128;
  localparam int unsigned MacroAddrW = 8;
  localparam bit UseMacro = (Words * Width > 4096) && (Words <= MacroWords)
                         && (Width <= MacroWidth);

  if (UseMacro) begin : g_macro
    logic [MacroWidth-1:0] macro_wdata;
    logic [MacroWidth-1:0] macro_rdata;

    assign macro_wdata = MacroWidth'(wdata_i);
    assign rdata_o     = macro_rdata[Width-1:0];

    fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(MacroAddrW'(addr_i)),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flops
    // -------------------------------------------------------------------------
    // Register array
    // -------------------------------------------------------------------------
    // Rounded up to a power of two, so no address reads past the array
    logic [Width-1:0] mem_q   [2**AddrW];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule

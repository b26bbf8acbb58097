// =============================================================================
// bgw_ram_1r1w.sv
// Two-port RAM wrapper, one-cycle read latency
// =============================================================================

module bgw_ram_1r1w #(
    parameter  int unsigned Words = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input logic clk_i,

    // Write port
    input logic             we_i,
    input logic [AddrW-1:0] waddr_i,
    input logic [Width-1:0] wdata_i,

    // Read port
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

`ifdef BGW_RAM_MACRO
  // ---------------------------------------------------------------------------
  // Platform macros
  // ---------------------------------------------------------------------------
  // Synthesis defines BGW_RAM_MACRO. Arrays above 4,096 bits of up to 64 words
  // go into 64 x 64 register-file macros placed side by side, and the unused
  // bits of the last one are tied off.
  localparam int unsigned MacroWords = 64;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrW = 6;
  localparam int unsigned NumMacros  = (Width + MacroWidth - 1) / MacroWidth;
  localparam bit UseMacro = (Words * Width > 4096) && (Words <= MacroWords);

  if (UseMacro) begin : g_macro
    logic [NumMacros*MacroWidth-1:0] macro_wdata;
    logic [NumMacros*MacroWidth-1:0] macro_rdata;

    assign macro_wdata = (NumMacros * MacroWidth)'(wdata_i);
    assign rdata_o     = macro_rdata[Width-1:0];

    for (genvar m = 0; m < NumMacros; m++) begin : g_slice
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (MacroAddrW'(raddr_i)),
          .rdata_out(macro_rdata[m*MacroWidth+:MacroWidth]),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (MacroAddrW'(waddr_i)),
          .wdata_in (macro_wdata[m*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end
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
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // A read of the word being written returns its old contents
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule

// =============================================================================
// tb_errlog_gate_reset.sv
// Error logger netlist out of reset from X
// =============================================================================

`timescale 1ns / 1ps

module tb_errlog_gate_reset;
  import bgw_el_pkg::*;

  localparam int unsigned PorCycles  = 5;
  localparam int unsigned IdleCycles = 200;
  localparam int unsigned WarmCycles = 4;
  localparam int unsigned ReadLimit  = 8;
  localparam logic [31:0] IdAddr     = 32'h000;
  localparam logic [31:0] IdValue    = 32'h4247_4C01;

  logic                  clk;
  logic                  por_n;
  logic                  rst_n;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [   ElAddrW-1:0] paddr;
  logic [   ElDataW-1:0] pwdata;
  logic [ ElDataW/8-1:0] pstrb;
  logic [   ElDataW-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;
  logic                  fatal;
  logic                  retire_req;
  logic [      SetW-1:0] retire_set;
  logic [      WayW-1:0] retire_way;
  logic [RetireIdxW-1:0] retire_tag;
  logic [      SetW-1:0] lookup_set;
  logic [   NumWays-1:0] lookup_mask;

  int unsigned errors;
  int unsigned cycle;
  bit          in_reset;

  // ---------------------------------------------------------------------------
  // Netlist under the RTL top's name
  // ---------------------------------------------------------------------------
  bgw_errlog_top u_top (
      .clk_i           (clk),
      .por_ni          (por_n),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (3'b000),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .irq_o           (irq),
      .fatal_o         (fatal),
      .data_err_valid_i(1'b0),
      .data_err_i      ('0),
      .tag_err_valid_i (1'b0),
      .tag_err_i       ('0),
      .retire_req_o    (retire_req),
      .retire_set_o    (retire_set),
      .retire_way_o    (retire_way),
      .retire_tag_o    (retire_tag),
      .retire_ack_i    (1'b0),
      .retire_ack_tag_i('0),
      .lookup_set_i    (lookup_set),
      .lookup_mask_o   (lookup_mask)
  );

  // ---------------------------------------------------------------------------
  // Clock, 600 MHz
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #0.833 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Output checks before each rising edge
  // ---------------------------------------------------------------------------
  // Every control output must be known in every cycle. With no report, no
  // command and an empty table, the logger must also keep them at rest, and
  // pready_o low while a reset holds the APB slave.
  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  task automatic check_outputs(input bit apb_idle);
    if ($isunknown({pready, pslverr, irq, fatal, retire_req, lookup_mask})) begin
      fail($sformatf("control output unknown: pready %b pslverr %b irq %b fatal %b req %b mask %b",
                     pready, pslverr, irq, fatal, retire_req, lookup_mask));
    end
    if (irq !== 1'b0 || fatal !== 1'b0 || retire_req !== 1'b0 || lookup_mask !== '0) begin
      fail($sformatf("output not at rest: irq %b fatal %b req %b mask %h", irq, fatal, retire_req,
                     lookup_mask));
    end
    if ((in_reset || apb_idle) && pready !== 1'b0) begin
      fail("pready_o high with no transfer or in reset");
    end
  endtask

  task automatic step(input bit apb_idle = 1'b1);
    @(negedge clk);
    check_outputs(apb_idle);
    cycle++;
    lookup_set = SetW'(cycle * 37);
  endtask

  // ---------------------------------------------------------------------------
  // APB read of the identification register
  // ---------------------------------------------------------------------------
  task automatic read_id();
    int unsigned waited;

    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = ElAddrW'(IdAddr);
    step(1'b0);
    penable = 1'b1;
    waited  = 0;
    do begin
      step(1'b0);
      waited++;
    end while (pready !== 1'b1 && waited < ReadLimit);

    if (pready !== 1'b1) begin
      fail("no pready_o for the ID read");
    end else if (prdata !== IdValue || pslverr !== 1'b0) begin
      fail($sformatf("ID read %h with pslverr %b, expected %h", prdata, pslverr, IdValue));
    end
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    errors     = 0;
    cycle      = 0;
    in_reset   = 1'b1;
    por_n      = 1'b0;
    rst_n      = 1'b1;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '1;
    lookup_set = '0;

    // Power-on reset from X, then its synchronizers
    repeat (PorCycles) step();
    por_n = 1'b1;
    repeat (4) step();
    in_reset = 1'b0;
    repeat (IdleCycles) step();
    read_id();
    repeat (4) step();

    // Warm reset, its synchronizer and the release
    rst_n    = 1'b0;
    in_reset = 1'b1;
    repeat (WarmCycles) step();
    rst_n = 1'b1;
    repeat (4) step();
    in_reset = 1'b0;
    repeat (IdleCycles) step();
    read_id();
    repeat (4) step();

    if (errors == 0) begin
      $display("PASS: %0d cycles, control outputs known and at rest, ID read after both resets",
               cycle);
    end else begin
      $display("FAIL: %0d errors in %0d cycles", errors, cycle);
    end
    $finish;
  end

endmodule

// =============================================================================
// bgw_reg_port.sv
// APB and TAP access port of a register file
// =============================================================================

`include "bgw_assert.svh"

module bgw_reg_port
  import bgw_pkg::*;
#(
    parameter int unsigned ApbAddrW  = RegAddrW,
    parameter int unsigned StatusW   = TapStatusW,
    parameter bit          LateReads = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  RegDataW-1:0] pwdata_i,
    input  logic [RegDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  RegDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // Register access from the TAP, core domain
    input  bgw_reg_req_t               tap_req_i,
    output bgw_reg_rsp_t               tap_rsp_o,
    input  logic         [StatusW-1:0] status_i,
    output logic         [StatusW-1:0] tap_status_o,

    // Access to the register file
    output logic                acc_valid_o,
    output logic                acc_apb_o,
    output logic                acc_write_o,
    output logic [RegAddrW-1:0] acc_addr_o,
    output logic [RegDataW-1:0] acc_wdata_o,
    output logic                acc_strb_ok_o,
    input  logic                acc_err_i,
    input  logic [RegDataW-1:0] rd_data_i,

    // Reads answered in a later cycle
    input logic                late_read_i,
    input logic                late_idle_i,
    input logic                late_tap_i,
    input logic                late_done_i,
    input logic [RegDataW-1:0] late_rdata_i
);

  if (ApbAddrW > RegAddrW) begin : g_addr_check
    $error("APB address wider than the register address");
  end

  // ---------------------------------------------------------------------------
  // Later reads
  // ---------------------------------------------------------------------------
  // A read that the register file cannot answer at once (late_read_i) starts
  // when late_idle_i allows it and is answered by late_done_i. While the TAP
  // owns such a read (late_tap_i), no other TAP request is served.
  logic late_read;
  logic late_idle;
  logic late_tap;
  logic late_done;

  assign late_read = LateReads && late_read_i;
  assign late_idle = LateReads && late_idle_i;
  assign late_tap  = LateReads && late_tap_i;
  assign late_done = LateReads && late_done_i;

  // ---------------------------------------------------------------------------
  // Port selection
  // ---------------------------------------------------------------------------
  // The APB request is registered in its setup phase, performed in the first
  // cycle of its access phase and answered from registers in the next, so no
  // APB input reaches logic beyond a register. The TAP is served in a cycle in
  // which APB performs nothing, and not in the cycle that carries its own
  // response, because its request is still high then.
  logic                        apb_req_q;
  logic                        apb_write_q;
  logic         [ApbAddrW-1:0] apb_addr_q;
  logic         [RegDataW-1:0] apb_wdata_q;
  logic                        apb_strb_ok_q;
  logic                        apb_wait_q;
  logic                        pready_q;
  logic                        pslverr_q;
  logic         [RegDataW-1:0] prdata_q;
  bgw_reg_rsp_t                tap_rsp_q;

  logic                        apb_access;
  logic                        tap_serve;
  logic                        acc_valid;
  logic                        acc_write;

  assign apb_access    = apb_req_q;
  assign tap_serve     = tap_req_i.valid && !apb_access && !tap_rsp_q.ready && !late_tap;

  assign acc_valid     = apb_access || tap_serve;
  assign acc_write     = apb_access ? apb_write_q : tap_req_i.write;

  assign acc_valid_o   = acc_valid;
  assign acc_apb_o     = apb_access;
  assign acc_write_o   = acc_write;
  assign acc_addr_o    = apb_access ? RegAddrW'(apb_addr_q) : tap_req_i.addr;
  assign acc_wdata_o   = apb_access ? apb_wdata_q : tap_req_i.wdata;
  assign acc_strb_ok_o = !apb_access || apb_strb_ok_q;

  // ---------------------------------------------------------------------------
  // APB response
  // ---------------------------------------------------------------------------
  // A transfer open when the core reset ends is registered in the first cycle
  // after it, so it takes one more wait state. The reset clears pready_q at
  // once, so no transfer completes while the core is in reset.
  logic apb_capture;
  logic apb_fire;
  logic apb_late_start;
  logic apb_late_done;

  assign apb_capture    = psel_i && !apb_req_q && !apb_wait_q && !pready_q;
  assign apb_fire       = apb_access && !late_read;
  assign apb_late_start = apb_access && late_read && late_idle;
  assign apb_late_done  = late_done && !late_tap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_req_q     <= 1'b0;
      apb_write_q   <= 1'b0;
      apb_addr_q    <= '0;
      apb_wdata_q   <= '0;
      apb_strb_ok_q <= 1'b0;
    end else begin
      if (apb_capture) begin
        apb_req_q     <= 1'b1;
        apb_write_q   <= pwrite_i;
        apb_addr_q    <= paddr_i;
        apb_wdata_q   <= pwdata_i;
        apb_strb_ok_q <= pstrb_i == '1;
      end else if (apb_fire || apb_late_start) begin
        apb_req_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_wait_q <= 1'b0;
      pready_q   <= 1'b0;
      pslverr_q  <= 1'b0;
      prdata_q   <= '0;
    end else begin
      pready_q  <= apb_fire || apb_late_done;
      pslverr_q <= apb_fire && acc_err_i;
      prdata_q  <= '0;
      if (apb_fire && !acc_write && !acc_err_i) begin
        prdata_q <= rd_data_i;
      end
      if (apb_late_done) begin
        prdata_q <= late_rdata_i;
      end
      if (apb_late_start) begin
        apb_wait_q <= 1'b1;
      end else if (apb_late_done) begin
        apb_wait_q <= 1'b0;
      end
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  // ---------------------------------------------------------------------------
  // TAP response and status
  // ---------------------------------------------------------------------------
  bgw_reg_rsp_t tap_rsp_d;

  always_comb begin
    tap_rsp_d = '0;
    if (tap_serve && !late_read) begin
      tap_rsp_d.ready = 1'b1;
      tap_rsp_d.err   = acc_err_i;
      tap_rsp_d.rdata = (acc_write || acc_err_i) ? '0 : rd_data_i;
    end else if (late_tap && late_done) begin
      tap_rsp_d.ready = 1'b1;
      tap_rsp_d.rdata = late_rdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_rsp_q    <= '0;
      tap_status_o <= '0;
    end else begin
      tap_rsp_q    <= tap_rsp_d;
      tap_status_o <= status_i;
    end
  end

  assign tap_rsp_o = tap_rsp_q;

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^pprot_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // APB transfers
  `BGW_ASSUME(m_apb_setup, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_ni)
  `BGW_ASSUME(m_apb_held, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                          (pwrite_i) && $stable(paddr_i) && $stable(pwdata_i) && $stable(pstrb_i),
              clk_i, rst_ni)
  `BGW_ASSERT(a_pslverr_ready, pslverr_o |-> pready_o, clk_i, rst_ni)
  `BGW_ASSERT(a_pready_access, pready_o |-> psel_i && penable_i, clk_i, rst_ni)
  `BGW_ASSERT(a_pready_pulse, pready_o |=> !pready_o, clk_i, rst_ni)
  `BGW_ASSERT(a_apb_one_wait, apb_fire |=> pready_o, clk_i, rst_ni)
  // The release edge samples the reset still low, so the antecedent carries it
  `BGW_ASSERT(a_apb_setup_taken, rst_ni && psel_i && !penable_i |=> apb_req_q, clk_i, rst_ni)
  `BGW_ASSERT(a_apb_req_access, apb_req_q |-> psel_i && penable_i, clk_i, rst_ni)
  `BGW_ASSERT(
      a_apb_req_matches,
      apb_req_q |-> apb_write_q == pwrite_i && apb_addr_q == paddr_i && apb_wdata_q == pwdata_i && apb_strb_ok_q == (pstrb_i == '1),
      clk_i, rst_ni)
  `BGW_ASSERT(a_apb_no_early_ready, psel_i && !penable_i |-> !pready_o, clk_i, rst_ni)
  `BGW_ASSERT(a_prdata_idle, !pready_o |-> prdata_o == '0, clk_i, rst_ni)
  `BGW_ASSERT(a_prdata_write, pready_o && pwrite_i |-> prdata_o == '0, clk_i, rst_ni)

  // Later reads
  `BGW_ASSERT(a_apb_late_answer, apb_late_done |=> pready_o && !pslverr_o, clk_i, rst_ni)
  `BGW_ASSERT(a_apb_wait_late, apb_wait_q |-> !late_idle && !late_tap, clk_i, rst_ni)
  `BGW_ASSERT(a_late_owner_idle, late_tap |-> !late_idle, clk_i, rst_ni)

  // Port arbitration
  `BGW_ASSERT(a_one_port_served, !(apb_access && tap_serve), clk_i, rst_ni)
  `BGW_ASSERT(a_tap_rsp_pulse, tap_rsp_o.ready |=> !tap_rsp_o.ready, clk_i, rst_ni)
  `BGW_ASSERT(a_tap_rsp_requested, tap_rsp_o.ready |-> tap_req_i.valid, clk_i, rst_ni)
  `BGW_ASSERT(a_tap_req_held, tap_req_i.valid && !tap_rsp_o.ready |=> tap_req_i.valid && $stable
                              (tap_req_i), clk_i, rst_ni)

  `BGW_ASSERT_KNOWN(a_pready_known, pready_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_tap_ready_known, tap_rsp_o.ready, clk_i, rst_ni)

  `BGW_COVER(c_apb_tap_meet, apb_access && tap_req_i.valid, clk_i, rst_ni)

endmodule

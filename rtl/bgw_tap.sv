// =============================================================================
// bgw_tap.sv
// IEEE 1149.1 TAP with register access to the core
// =============================================================================

`include "bgw_assert.svh"

module bgw_tap
  import bgw_pkg::*;
#(
    parameter logic        [31:0] IdCode  = 32'h0000_0001,
    parameter int unsigned        StatusW = TapStatusW
) (
    // Test clock domain
    input  logic tck_i,
    input  logic trst_ni,
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,
    output logic tdo_en_o,

    // Core clock domain
    input  logic                          clk_i,
    input  logic                          rst_ni,
    output bgw_reg_req_t                  reg_req_o,
    input  bgw_reg_rsp_t                  reg_rsp_i,
    input  logic         [   StatusW-1:0] status_i
);

  // ---------------------------------------------------------------------------
  // Instructions and data register lengths
  // ---------------------------------------------------------------------------
  localparam int unsigned IrW = 4;
  localparam int unsigned AccessW = 48;
  localparam int unsigned IdcodeW = 32;
  localparam int unsigned AccessBit = 47;
  localparam int unsigned WriteBit = 46;
  localparam int unsigned DoneBit = 32;
  localparam int unsigned ErrBit = 33;

  localparam logic [IrW-1:0] IrIdcode = 4'b0001;
  localparam logic [IrW-1:0] IrRegAccess = 4'b1000;
  localparam logic [IrW-1:0] IrStatus = 4'b1001;
  localparam logic [IrW-1:0] IrBypass = 4'b1111;
  localparam logic [IrW-1:0] IrCapture = 4'b0101;

  typedef enum logic [3:0] {
    TestLogicReset = 4'h0,
    RunTestIdle    = 4'h1,
    SelectDrScan   = 4'h2,
    CaptureDr      = 4'h3,
    ShiftDr        = 4'h4,
    Exit1Dr        = 4'h5,
    PauseDr        = 4'h6,
    Exit2Dr        = 4'h7,
    UpdateDr       = 4'h8,
    SelectIrScan   = 4'h9,
    CaptureIr      = 4'hA,
    ShiftIr        = 4'hB,
    Exit1Ir        = 4'hC,
    PauseIr        = 4'hD,
    Exit2Ir        = 4'hE,
    UpdateIr       = 4'hF
  } tap_state_e;

  typedef enum logic [1:0] {
    SelBypass,
    SelIdcode,
    SelAccess,
    SelStatus
  } dr_sel_e;

  // ---------------------------------------------------------------------------
  // Controller
  // ---------------------------------------------------------------------------
  tap_state_e state_q;
  tap_state_e state_d;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      TestLogicReset: state_d = tms_i ? TestLogicReset : RunTestIdle;
      RunTestIdle:    state_d = tms_i ? SelectDrScan : RunTestIdle;
      SelectDrScan:   state_d = tms_i ? SelectIrScan : CaptureDr;
      CaptureDr:      state_d = tms_i ? Exit1Dr : ShiftDr;
      ShiftDr:        state_d = tms_i ? Exit1Dr : ShiftDr;
      Exit1Dr:        state_d = tms_i ? UpdateDr : PauseDr;
      PauseDr:        state_d = tms_i ? Exit2Dr : PauseDr;
      Exit2Dr:        state_d = tms_i ? UpdateDr : ShiftDr;
      UpdateDr:       state_d = tms_i ? SelectDrScan : RunTestIdle;
      SelectIrScan:   state_d = tms_i ? TestLogicReset : CaptureIr;
      CaptureIr:      state_d = tms_i ? Exit1Ir : ShiftIr;
      ShiftIr:        state_d = tms_i ? Exit1Ir : ShiftIr;
      Exit1Ir:        state_d = tms_i ? UpdateIr : PauseIr;
      PauseIr:        state_d = tms_i ? Exit2Ir : PauseIr;
      Exit2Ir:        state_d = tms_i ? UpdateIr : ShiftIr;
      UpdateIr:       state_d = tms_i ? SelectDrScan : RunTestIdle;
      default:        state_d = TestLogicReset;
    endcase
  end

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      state_q <= TestLogicReset;
    end else begin
      state_q <= state_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Instruction register
  // ---------------------------------------------------------------------------
  logic [IrW-1:0] ir_shift_q;
  logic [IrW-1:0] ir_q;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ir_shift_q <= '0;
      ir_q       <= IrIdcode;
    end else begin
      unique case (state_q)
        TestLogicReset: ir_q <= IrIdcode;
        CaptureIr:      ir_shift_q <= IrCapture;
        ShiftIr:        ir_shift_q <= {tdi_i, ir_shift_q[IrW-1:1]};
        UpdateIr:       ir_q <= ir_shift_q;
        default:        ;
      endcase
    end
  end

  dr_sel_e dr_sel;

  always_comb begin
    unique case (ir_q)
      IrIdcode:    dr_sel = SelIdcode;
      IrRegAccess: dr_sel = SelAccess;
      IrStatus:    dr_sel = SelStatus;
      IrBypass:    dr_sel = SelBypass;
      default:     dr_sel = SelBypass;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Status crossing
  // ---------------------------------------------------------------------------
  // The status crosses as one held word with a toggle request and acknowledge.
  // Both halves are reset by the TAP reset alone, so a core reset never cuts a
  // transfer short and the word simply carries the core's reset value.
  logic               rst_status_n;
  logic               status_req_q;
  logic               status_req_tck;
  logic               status_ack_q;
  logic               status_ack_core;
  logic               status_take;
  logic               status_load;
  logic [StatusW-1:0] status_word_q;
  logic [StatusW-1:0] status_tck_q;

  bgw_rst_sync u_rst_sync_status (
      .clk_i (clk_i),
      .rst_ni(trst_ni),
      .rst_no(rst_status_n)
  );

  // Core clock side
  bgw_sync u_sync_status_ack (
      .clk_i (clk_i),
      .rst_ni(rst_status_n),
      .d_i   (status_ack_q),
      .q_o   (status_ack_core)
  );

  // Every bit of status_i must come from a register of clk_i whose reset is
  // taken at an edge, because a bit cleared between edges can be taken mid-change.
  assign status_take = status_ack_core == status_req_q;

  always_ff @(posedge clk_i or negedge rst_status_n) begin
    if (!rst_status_n) begin
      status_req_q <= 1'b0;
    end else if (status_take) begin
      status_req_q <= !status_req_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (status_take) begin
      status_word_q <= status_i;
    end
  end

  // Test clock side
  bgw_sync u_sync_status_req (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .d_i   (status_req_q),
      .q_o   (status_req_tck)
  );

  assign status_load = status_req_tck != status_ack_q;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      status_ack_q <= 1'b0;
      status_tck_q <= '0;
    end else begin
      status_ack_q <= status_req_tck;
      if (status_load) begin
        status_tck_q <= status_word_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register-access handshake, test clock side
  // ---------------------------------------------------------------------------
  // The payload and result registers carry no reset: they change only on
  // issue and on completion, so a reset of either domain never alters a value
  // that the other domain is about to sample.
  logic                req_q;
  logic                ack_core;
  logic                ack_tck;
  logic                pending_q;
  logic                capture_done_q;
  logic                access_done;
  logic                issue;
  logic                payload_write_q;
  logic [RegAddrW-1:0] payload_addr_q;
  logic [RegDataW-1:0] payload_wdata_q;
  logic                result_err_q;
  logic [RegDataW-1:0] result_rdata_q;
  logic                core_err;
  logic [RegDataW-1:0] core_rdata;
  logic [ AccessW-1:0] dr_shift_q;

  bgw_sync u_sync_ack (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .d_i   (ack_core),
      .q_o   (ack_tck)
  );

  assign access_done = !pending_q && !ack_tck;
  assign issue       = (state_q == UpdateDr) && (dr_sel == SelAccess)
                    && dr_shift_q[AccessBit] && capture_done_q;

  // The result is reset because Capture-DR shows it before any access completes
  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      req_q          <= 1'b0;
      pending_q      <= 1'b0;
      capture_done_q <= 1'b0;
      result_err_q   <= 1'b0;
      result_rdata_q <= '0;
    end else begin
      if ((state_q == CaptureDr) && (dr_sel == SelAccess)) begin
        capture_done_q <= access_done;
      end

      if (issue) begin
        req_q     <= 1'b1;
        pending_q <= 1'b1;
      end else if (req_q && ack_tck) begin
        req_q <= 1'b0;
      end else if (!req_q && !ack_tck) begin
        pending_q <= 1'b0;
      end

      if (req_q && ack_tck) begin
        result_err_q   <= core_err;
        result_rdata_q <= core_rdata;
      end
    end
  end

  always_ff @(posedge tck_i) begin
    if (issue) begin
      payload_write_q <= dr_shift_q[WriteBit];
      payload_addr_q  <= dr_shift_q[RegDataW+:RegAddrW];
      payload_wdata_q <= dr_shift_q[RegDataW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Data registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      dr_shift_q <= '0;
    end else if (state_q == CaptureDr) begin
      unique case (dr_sel)
        SelIdcode: dr_shift_q <= AccessW'(IdCode);
        SelStatus: dr_shift_q <= AccessW'(status_tck_q);
        SelAccess: begin
          dr_shift_q               <= '0;
          dr_shift_q[RegDataW-1:0] <= access_done ? result_rdata_q : '0;
          dr_shift_q[DoneBit]      <= access_done;
          dr_shift_q[ErrBit]       <= access_done && result_err_q;
        end
        default:   dr_shift_q <= '0;
      endcase
    end else if (state_q == ShiftDr) begin
      unique case (dr_sel)
        SelIdcode: dr_shift_q[IdcodeW-1:0] <= {tdi_i, dr_shift_q[IdcodeW-1:1]};
        SelStatus: dr_shift_q[StatusW-1:0] <= {tdi_i, dr_shift_q[StatusW-1:1]};
        SelAccess: dr_shift_q <= {tdi_i, dr_shift_q[AccessW-1:1]};
        default:   dr_shift_q[0] <= tdi_i;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Test data out, falling edge
  // ---------------------------------------------------------------------------
  logic tdo_q;
  logic tdo_en_q;

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_q    <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_q    <= (state_q == ShiftIr) ? ir_shift_q[0] : dr_shift_q[0];
      tdo_en_q <= (state_q == ShiftIr) || (state_q == ShiftDr);
    end
  end

  assign tdo_o    = tdo_q;
  assign tdo_en_o = tdo_en_q;

  // ---------------------------------------------------------------------------
  // Core clock side
  // ---------------------------------------------------------------------------
  bgw_tap_core u_core (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_i          (req_q),
      .payload_write_i(payload_write_q),
      .payload_addr_i (payload_addr_q),
      .payload_wdata_i(payload_wdata_q),
      .ack_o          (ack_core),
      .err_o          (core_err),
      .rdata_o        (core_rdata),
      .reg_req_o      (reg_req_o),
      .reg_rsp_i      (reg_rsp_i)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `BGW_ASSERT(a_req_held_until_ack, req_q && !ack_tck |=> req_q, tck_i, trst_ni)
  `BGW_ASSERT(a_no_issue_while_pending, issue |-> !pending_q, tck_i, trst_ni)
  `BGW_ASSERT(a_payload_stable, req_q && $past(req_q) |-> $stable(payload_addr_q) && $stable
                                (payload_wdata_q) && $stable(payload_write_q), tck_i, trst_ni)
  `BGW_ASSERT_KNOWN(a_state_known, state_q, tck_i, trst_ni)

  // Status crossing
  `BGW_ASSERT(a_status_word_held, status_load |-> $stable(status_word_q), tck_i, trst_ni)
  `BGW_ASSERT(a_status_word_kept, status_req_q != status_ack_core |=> $stable(status_word_q),
              clk_i, rst_status_n)
  `BGW_ASSERT_KNOWN(a_status_req_known, status_req_q, clk_i, rst_status_n)

endmodule

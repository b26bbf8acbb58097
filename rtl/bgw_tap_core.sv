// =============================================================================
// bgw_tap_core.sv
// Core side of the TAP register-access handshake
// =============================================================================

`include "bgw_assert.svh"

module bgw_tap_core
  import bgw_pkg::*;
#(
    parameter int unsigned FillCycles = 3,
    parameter int unsigned ArmCycles  = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Handshake with the test clock side
    input  logic                req_i,
    input  logic                payload_write_i,
    input  logic [RegAddrW-1:0] payload_addr_i,
    input  logic [RegDataW-1:0] payload_wdata_i,
    output logic                ack_o,
    output logic                err_o,
    output logic [RegDataW-1:0] rdata_o,

    // Register file
    output bgw_reg_req_t reg_req_o,
    input  bgw_reg_rsp_t reg_rsp_i
);

  localparam int unsigned ArmW = $clog2(ArmCycles + 1);

  typedef enum logic [2:0] {
    StArm,
    StStale,
    StIdle,
    StAccess,
    StAck
  } core_state_e;

  core_state_e                state_q;
  core_state_e                state_d;
  logic        [    ArmW-1:0] arm_count_q;
  logic                       req_sync;
  logic                       req_prev_q;
  logic                       req_rise;
  logic                       dropped_q;
  logic                       dropped_d;
  logic                       renewed_q;
  logic                       renewed_d;
  logic                       ack_q;
  logic                       ack_d;
  logic                       capture;
  logic                       respond;
  logic                       respond_err;
  logic                       access_write_q;
  logic        [RegAddrW-1:0] access_addr_q;
  logic        [RegDataW-1:0] access_wdata_q;
  logic                       rsp_err_q;
  logic        [RegDataW-1:0] rsp_rdata_q;

  bgw_sync u_sync_req (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (req_i),
      .q_o   (req_sync)
  );

  assign req_rise = req_sync && !req_prev_q;

  // ---------------------------------------------------------------------------
  // Access sequencing
  // ---------------------------------------------------------------------------
  // After a core reset the request line is ignored until the synchronizer has
  // filled. A request high at that point was issued before or during the reset
  // and is answered with an error. That answer waits until ArmCycles cycles
  // after the reset, so the test clock side has seen the reset drop the
  // acknowledge before it can rise again.
  always_comb begin
    state_d     = state_q;
    dropped_d   = dropped_q;
    renewed_d   = renewed_q;
    ack_d       = ack_q;
    capture     = 1'b0;
    respond     = 1'b0;
    respond_err = 1'b0;

    unique case (state_q)
      StArm: begin
        if (arm_count_q == ArmW'(FillCycles)) begin
          state_d = req_sync ? StStale : StIdle;
        end
      end

      StStale: begin
        if (!req_sync) begin
          state_d = StIdle;
        end else if (arm_count_q == ArmW'(ArmCycles)) begin
          respond     = 1'b1;
          respond_err = 1'b1;
          ack_d       = 1'b1;
          state_d     = StAck;
        end
      end

      StIdle: begin
        if (req_rise) begin
          capture = 1'b1;
          state_d = StAccess;
        end
      end

      StAccess: begin
        if (!req_sync) begin
          dropped_d = 1'b1;
        end
        if (dropped_q && req_rise) begin
          renewed_d = 1'b1;
        end
        if (reg_rsp_i.ready) begin
          if (dropped_q || !req_sync) begin
            // Response of an access whose request was withdrawn by a TAP reset
            dropped_d = 1'b0;
            renewed_d = 1'b0;
            if (renewed_q || (dropped_q && req_rise)) begin
              capture = 1'b1;
            end else begin
              state_d = StIdle;
            end
          end else begin
            respond = 1'b1;
            ack_d   = 1'b1;
            state_d = StAck;
          end
        end
      end

      StAck: begin
        if (!req_sync) begin
          ack_d   = 1'b0;
          state_d = StIdle;
        end
      end

      default: state_d = StArm;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StArm;
      arm_count_q <= '0;
      req_prev_q  <= 1'b0;
      dropped_q   <= 1'b0;
      renewed_q   <= 1'b0;
      ack_q       <= 1'b0;
    end else begin
      state_q    <= state_d;
      req_prev_q <= req_sync;
      dropped_q  <= dropped_d;
      renewed_q  <= renewed_d;
      ack_q      <= ack_d;
      if (((state_q == StArm) || (state_q == StStale)) && (arm_count_q != ArmW'(ArmCycles))) begin
        arm_count_q <= arm_count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Payload and response, no reset
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (capture) begin
      access_write_q <= payload_write_i;
      access_addr_q  <= payload_addr_i;
      access_wdata_q <= payload_wdata_i;
    end
    if (respond) begin
      rsp_err_q   <= respond_err || reg_rsp_i.err;
      rsp_rdata_q <= respond_err ? '0 : reg_rsp_i.rdata;
    end
  end

  assign reg_req_o.valid = (state_q == StAccess);
  assign reg_req_o.write = access_write_q;
  assign reg_req_o.addr = access_addr_q;
  assign reg_req_o.wdata = access_wdata_q;

  assign ack_o = ack_q;
  assign err_o = rsp_err_q;
  assign rdata_o = rsp_rdata_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `BGW_ASSERT(a_valid_held, reg_req_o.valid && !reg_rsp_i.ready |=> reg_req_o.valid, clk_i, rst_ni)
  `BGW_ASSERT(a_request_stable, reg_req_o.valid && $past(reg_req_o.valid) && !$past
                                (reg_rsp_i.ready) |-> $stable(reg_req_o), clk_i, rst_ni)
  `BGW_ASSERT(a_ready_only_when_valid, reg_rsp_i.ready |-> reg_req_o.valid, clk_i, rst_ni)
  `BGW_ASSERT(a_ack_drops_after_request, ack_q && !req_sync |=> !ack_q, clk_i, rst_ni)

endmodule

// =============================================================================
// bgw_repair_window.sv
// Register window onto the repair image
// =============================================================================

`include "bgw_assert.svh"

module bgw_repair_window
  import bgw_pkg::*;
  import bgw_repair_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Request from the register file
    input  logic                win_req_i,
    input  logic [WinWordW-1:0] win_word_i,
    output logic                win_ack_o,
    output logic [RegDataW-1:0] win_rdata_o,

    // Image read, taken in the cycle issue_o is high
    input  logic       image_valid_i,
    output logic       issue_o,
    input  bgw_image_t ram_rdata_i
);

  localparam int unsigned WaitW = 4;
  localparam int unsigned Limit = 14;

  // Word fields
  localparam int unsigned EnBit = 16;
  localparam int unsigned FusedBit = 17;
  localparam int unsigned OutcomeLsb = 24;

  typedef enum logic [1:0] {
    StIdle,
    StData,
    StAck
  } state_e;

  state_e                state_q;
  logic   [WinWordW-1:0] word_q;
  logic   [RegDataW-1:0] rdata_q;
  logic   [RegDataW-1:0] format;

  assign issue_o = win_req_i && (state_q == StIdle);

  // ---------------------------------------------------------------------------
  // Slot word
  // ---------------------------------------------------------------------------
  always_comb begin
    logic             fused;
    logic             enable;
    logic [ RowW-1:0] addr;
    logic [SlotW-2:0] index;

    index = word_q[SlotW-2:0];
    fused = ram_rdata_i.fused[word_q];
    if (word_q < WinWordW'(SpareRows)) begin
      enable = ram_rdata_i.slots.row[index].en;
      addr   = ram_rdata_i.slots.row[index].addr;
    end else begin
      enable = ram_rdata_i.slots.io[index].en;
      addr   = RowW'(ram_rdata_i.slots.io[index].addr);
    end

    format                                  = '0;
    format[RowW-1:0]                        = addr;
    format[EnBit]                           = enable;
    format[FusedBit]                        = fused;
    format[OutcomeLsb+:$bits(bgw_result_e)] = ram_rdata_i.outcome;
  end

  // The RAM keeps no reset, so the window reads zero until a load completes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      word_q  <= '0;
      rdata_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (issue_o) begin
            word_q  <= win_word_i;
            state_q <= StData;
          end
        end
        StData: begin
          rdata_q <= image_valid_i ? format : '0;
          state_q <= StAck;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  assign win_ack_o   = state_q == StAck;
  assign win_rdata_o = rdata_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (win_req_i && !win_ack_o) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  `BGW_ASSUME(m_win_held, (win_req_i && !win_ack_o) |=> (win_req_i && $stable(win_word_i)), clk_i,
              rst_ni)
  `BGW_ASSERT(a_win_ack_with_req, win_ack_o |-> win_req_i, clk_i, rst_ni)
  `BGW_ASSERT(a_win_latency, wait_q < WaitW'(Limit), clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_win_ack_known, win_ack_o, clk_i, rst_ni)

endmodule

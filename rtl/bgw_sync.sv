// =============================================================================
// bgw_sync.sv
// Two-flop synchronizer wrapper
// =============================================================================

module bgw_sync #(
    parameter int unsigned Width    = 1,
    parameter logic        ResetVal = 1'b0,
    parameter bit          HasReset = 1'b1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Width-1:0] meta_q;
  logic [Width-1:0] sync_q;

  if (HasReset) begin : gen_reset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_q <= {Width{ResetVal}};
        sync_q <= {Width{ResetVal}};
      end else begin
        meta_q <= d_i;
        sync_q <= meta_q;
      end
    end
  end else begin : gen_no_reset
    // The caller keeps the flops clocked through its reset, which flushes them
    logic unused_rst;

    assign unused_rst = rst_ni;

    always_ff @(posedge clk_i) begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

endmodule

// =============================================================================
// bgw_sync_metastable.sv
// Synchronizer model with random resolution, simulation only
// =============================================================================

// Stands in for rtl/bgw_sync.sv under the same name and ports. A bit whose
// input has changed since the last edge keeps its old value for one more
// destination cycle when a seeded draw says so, as a first flop that went
// metastable may resolve either way. Each bit draws on its own, so a word
// whose bits change together can arrive split over two cycles. Only the
// instances whose path holds the +sync_scope string draw, because a
// synchronizer fed from its own clock domain never goes metastable.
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
  logic [Width-1:0] late_q;
  longint unsigned  state;
  int unsigned      late_count;
  bit               drawing;

  // ---------------------------------------------------------------------------
  // Seed
  // ---------------------------------------------------------------------------
  // +sync_seed=N picks the run, and the instance path gives every
  // synchronizer a sequence of its own
  initial begin
    longint unsigned seed;
    string           path;
    string           scope;
    if (!$value$plusargs("sync_seed=%d", seed)) seed = 1;
    path    = $sformatf("%m");
    drawing = 1'b1;
    if ($value$plusargs("sync_scope=%s", scope)) begin
      drawing = 1'b0;
      for (int i = 0; i + scope.len() <= path.len(); i++) begin
        if (path.substr(i, i + scope.len() - 1) == scope) drawing = 1'b1;
      end
    end
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    for (int i = 0; i < path.len(); i++) begin
      state = (state ^ 64'(path[i])) * 64'h0000_0100_0000_01B3;
    end
    if (state == 0) state = 64'h1;
    late_q     = '0;
    late_count = 0;
  end

  function automatic bit draw();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[32];
  endfunction

  // ---------------------------------------------------------------------------
  // Resolution
  // ---------------------------------------------------------------------------
  task automatic sample();
    for (int unsigned b = 0; b < Width; b++) begin
      if (drawing && (d_i[b] !== meta_q[b]) && !late_q[b] && draw()) begin
        late_q[b] = 1'b1;
        late_count++;
      end else begin
        meta_q[b] = d_i[b];
        late_q[b] = 1'b0;
      end
    end
  endtask

  if (HasReset) begin : gen_reset
    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_q = {Width{ResetVal}};
        sync_q <= {Width{ResetVal}};
        late_q = '0;
      end else begin
        sync_q <= meta_q;
        sample();
      end
    end
  end else begin : gen_no_reset
    logic unused_rst;

    assign unused_rst = rst_ni;

    always @(posedge clk_i) begin
      sync_q <= meta_q;
      sample();
    end
  end

  assign q_o = sync_q;

endmodule

// =============================================================================
// bgw_func_traffic.sv
// Functional traffic and scoreboard of one macro
// =============================================================================

module bgw_func_traffic #(
  parameter int unsigned  Macro    = 0,
  parameter int unsigned  Group    = 0,
  parameter int unsigned  Words    = 1024,
  parameter int unsigned  Bits     = 144,
  parameter int unsigned  ReadLat  = 1,
  parameter int unsigned  Latency  = 8,
  localparam int unsigned AddrW    = $clog2(Words),
  localparam int unsigned ReqW     = 24,
  localparam int unsigned RepW     = 76,
  localparam int unsigned CountW   = 32,
  localparam int unsigned StampW   = 32
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              enable_i,
  input  logic [63:0]       seed_i,

  // Test path and harness events
  input  logic [ReqW-1:0]   test_req_i,
  input  logic              func_hold_i,
  input  logic              clear_i,
  input  logic              fault_we_i,
  input  logic [3:0]        fault_kind_i,
  input  logic [RepW-1:0]   rep_active_i,
  output logic              scrub_o,

  // Functional port of the collar
  output logic              func_ce_o,
  output logic              func_we_o,
  output logic [AddrW-1:0]  func_addr_o,
  output logic [Bits-1:0]   func_wdata_o,
  input  logic [Bits-1:0]   func_rdata_i,

  // Counts
  output logic [CountW-1:0] reads_checked_o,
  output logic [CountW-1:0] writes_done_o,
  output logic [CountW-1:0] dropped_o,
  output logic [CountW-1:0] hold_cycles_o,
  output logic [CountW-1:0] errors_o
);

  // ---------------------------------------------------------------------------
  // Request fields
  // ---------------------------------------------------------------------------
  localparam int unsigned ReqActive  = 23;
  localparam int unsigned ReqGroupLo = 18;
  localparam int unsigned ReqValid   = 17;
  localparam int unsigned ReqWrite   = 16;
  localparam int unsigned ReqAddrLo  = 5;
  localparam int unsigned ReqBgLo    = 3;
  localparam int unsigned ReqInverse = 2;
  localparam int unsigned ReqEos     = 1;
  localparam int unsigned ReportMax  = 8;

  logic        req_ours;
  logic        req_active;
  logic        req_write;
  logic        req_eos;
  logic [10:0] req_addr;
  logic        req_bit;

  assign req_ours   = test_req_i[ReqGroupLo+:5] == 5'(Group);
  assign req_active = req_ours && test_req_i[ReqActive];
  assign req_write  = req_ours && test_req_i[ReqValid] && test_req_i[ReqWrite];
  assign req_eos    = req_ours && test_req_i[ReqEos];
  assign req_addr   = test_req_i[ReqAddrLo+:11];

  // Data bit of a test write: background of row bit 0 and mux bit 0, then polarity
  always_comb begin
    unique case (test_req_i[ReqBgLo+:2])
      2'd0:    req_bit = 1'b0;
      2'd1:    req_bit = req_addr[2] ^ req_addr[0];
      2'd2:    req_bit = req_addr[2];
      default: req_bit = req_addr[0];
    endcase
    req_bit = req_bit ^ test_req_i[ReqInverse];
  end

  // ---------------------------------------------------------------------------
  // Shadow of the macro
  // ---------------------------------------------------------------------------
  // A word is known when its stamp equals the present epoch. Stale words are
  // known to be zero only after an array clear. An event after which the
  // array content cannot be predicted starts a new epoch with zero unknown.
  bit [Bits-1:0]   shadow[Words];
  bit [StampW-1:0] stamp [Words];
  bit [StampW-1:0] epoch;
  bit              zero_known;
  bit              faulty;
  bit              dirty_q;
  bit              seen_reset;
  bit [RepW-1:0]   rep_seen;

  // Reads in flight, due ReadLat cycles after issue
  bit              pipe_check[ReadLat];
  bit [Bits-1:0]   pipe_data [ReadLat];
  bit [AddrW-1:0]  pipe_addr [ReadLat];

  // Hold the specification predicts for the present cycle, and the cycles a
  // returned marker keeps it high after the present one
  bit              hold_expect;
  int unsigned     marker_left;

  bit [63:0]       rng;
  bit [AddrW-1:0]  hot_base;
  int unsigned     reports;

  logic [CountW-1:0] reads_checked_q;
  logic [CountW-1:0] writes_done_q;
  logic [CountW-1:0] dropped_q;
  logic [CountW-1:0] hold_cycles_q;
  logic [CountW-1:0] errors_q;

  bit              seeded;

  initial begin
    epoch      = 1;
    zero_known = 1'b0;
    seeded     = 1'b0;
  end

  function automatic bit [63:0] next_random();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng;
  endfunction

  function automatic bit known(input bit [AddrW-1:0] addr);
    return !faulty && (stamp[addr] == epoch || zero_known);
  endfunction

  function automatic bit [Bits-1:0] expected(input bit [AddrW-1:0] addr);
    return (stamp[addr] == epoch) ? shadow[addr] : '0;
  endfunction

  task automatic invalidate(input bit cleared);
    epoch      = epoch + 1'b1;
    zero_known = cleared;
  endtask

  task automatic fail(input string what);
    errors_q = errors_q + 1'b1;
    if (reports < ReportMax) begin
      $error("%m: assertion %s", what);
    end else if (reports == ReportMax) begin
      $display("%m: further mismatches of macro %0d are counted, not printed", Macro);
    end
    reports++;
  endtask

  // Scrub a macro dirtied by traffic at its first fault, so that the faults
  // act on the all-zero array the macro models of the tests start from. The
  // access of the same cycle counts as dirt, because the model applies it
  // before the scrub.
  assign scrub_o = fault_we_i && fault_kind_i != 4'd0 && !clear_i &&
                   (dirty_q || (func_ce_o && func_we_o));

  // ---------------------------------------------------------------------------
  // One cycle: check, apply, then draw the next access
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    bit [63:0]     draw;
    bit            performed;
    bit [Bits-1:0] data;

    // Seeded at the first edge, after the harness has read the seed
    if (!seeded) begin
      rng    = seed_i ^ (64'h9E37_79B9_7F4A_7C15 * 64'(Macro + 1));
      seeded = 1'b1;
    end

    if (enable_i) begin
      // Harness events, in the order the macro model takes them
      if (clear_i) begin
        invalidate(1'b1);
        faulty = 1'b0;
        dirty_q <= 1'b0;
      end else if (fault_we_i && fault_kind_i != 4'd0) begin
        faulty = 1'b1;
        if (scrub_o) begin
          invalidate(1'b1);
          dirty_q <= 1'b0;
        end
      end
      if (rep_active_i !== rep_seen) begin
        rep_seen = rep_active_i;
        invalidate(1'b0);
      end

      if (rst_ni !== 1'b1) begin
        // Test writes in the collar's pipeline are lost, and the functional
        // port's behaviour in reset is not specified
        invalidate(1'b0);
        seen_reset  = 1'b1;
        hold_expect = 1'b0;
        marker_left = 0;
        for (int i = 0; i < ReadLat; i++) pipe_check[i] = 1'b0;
        func_ce_o <= 1'b0;
        func_we_o <= 1'b0;
      end else if (seen_reset) begin
        // Hold of this cycle against the specification
        if (func_hold_i !== hold_expect) begin
          fail($sformatf("func_hold_window failed: macro %0d hold %b, expected %b",
                         Macro, func_hold_i, hold_expect));
        end
        if (hold_expect) hold_cycles_q = hold_cycles_q + 1'b1;

        // Read returned in this cycle
        if (pipe_check[ReadLat-1]) begin
          reads_checked_q = reads_checked_q + 1'b1;
          if (func_rdata_i !== pipe_data[ReadLat-1]) begin
            fail($sformatf("func_read_data failed: macro %0d word %0d read 0x%h, expected 0x%h",
                           Macro, pipe_addr[ReadLat-1], func_rdata_i, pipe_data[ReadLat-1]));
          end
        end
        for (int i = ReadLat - 1; i > 0; i--) begin
          pipe_check[i] = pipe_check[i-1];
          pipe_data[i]  = pipe_data[i-1];
          pipe_addr[i]  = pipe_addr[i-1];
        end
        pipe_check[0] = 1'b0;

        // Functional access of this cycle, dropped while the hold is due
        performed = func_ce_o && !hold_expect && !clear_i;
        if (func_ce_o && !performed) dropped_q = dropped_q + 1'b1;
        if (performed && !func_we_o) begin
          pipe_check[0] = known(func_addr_o);
          pipe_data[0]  = expected(func_addr_o);
          pipe_addr[0]  = func_addr_o;
        end
        if (performed && func_we_o) begin
          shadow[func_addr_o] = func_wdata_o;
          stamp[func_addr_o]  = epoch;
          writes_done_q       = writes_done_q + 1'b1;
          if (!scrub_o) dirty_q <= 1'b1;
        end

        // Test write of this cycle, which reaches the macro within the hold
        if (req_write && !clear_i && 32'(req_addr) < Words) begin
          shadow[AddrW'(req_addr)] = {Bits{req_bit}};
          stamp[AddrW'(req_addr)]  = epoch;
        end

        // Hold of the next cycle: an active request of the group, or a marker
        // taken at or before this cycle that has not yet returned
        hold_expect = req_active || req_eos || marker_left != 0;
        if (req_eos) marker_left = Latency - 1;
        else if (marker_left != 0) marker_left--;

        // Next access: three in four cycles, half of them on a few hot words.
        // A macro with faults is left alone, because its faults depend on the
        // data it holds.
        draw = next_random();
        if (!faulty && draw[1:0] != 2'b00) begin
          if (draw[9:4] == '0) hot_base = AddrW'(draw[63:32]);
          if (draw[2]) begin
            for (int k = 0; k < Bits; k += 64) begin
              data = (data << 64) | Bits'(next_random());
            end
            func_wdata_o <= data;
          end
          func_ce_o   <= 1'b1;
          func_we_o   <= draw[2];
          func_addr_o <= draw[3] ? hot_base + AddrW'(draw[12:10]) : AddrW'(draw[63:20]);
        end else begin
          func_ce_o <= 1'b0;
          func_we_o <= 1'b0;
        end
      end
    end
  end

  assign reads_checked_o = reads_checked_q;
  assign writes_done_o   = writes_done_q;
  assign dropped_o       = dropped_q;
  assign hold_cycles_o   = hold_cycles_q;
  assign errors_o        = errors_q;

  initial begin
    reads_checked_q = '0;
    writes_done_q   = '0;
    dropped_q       = '0;
    hold_cycles_q   = '0;
    errors_q        = '0;
    dirty_q         = 1'b0;
    func_ce_o       = 1'b0;
    func_we_o       = 1'b0;
    func_addr_o     = '0;
    func_wdata_o    = '0;
  end

endmodule

// =============================================================================
// bgw_lb_slice_model.sv
// Scanned slice logic with faults and quiesce responder
// =============================================================================

module bgw_lb_slice_model #(
    parameter int unsigned MaxLen    = 32,
    parameter int unsigned NumChains = 256,
    parameter int unsigned NumFaults = 8
) (
    input  logic                 clk_i,
    input  logic                 slice_rst_ni,
    input  logic                 scan_clk_i,
    input  logic                 scan_en_i,
    input  logic                 test_mode_i,
    input  logic [NumChains-1:0] chain_si_i,
    output logic [NumChains-1:0] chain_so_o,

    // Quiesce responder
    input  logic        quiesce_req_i,
    output logic        quiesce_ack_o,
    input  logic [15:0] quiesce_delay_i,
    output logic [31:0] quiesce_pulses_o,

    // Faults and X chains
    input logic                 fault_we_i,
    input logic [          2:0] fault_index_i,
    input logic [          2:0] fault_kind_i,
    input logic [         19:0] fault_cell_i,
    input logic [          7:0] fault_chain_i,
    input logic [          9:0] fault_position_i,
    input logic [NumChains-1:0] x_chains_i,
    input logic                 x_literal_i,
    input logic [         31:0] x_seed_i,

    // Probes
    input  logic [       7:0] probe_chain_i,
    output logic [MaxLen-1:0] probe_cells_o,
    output logic [      31:0] shifts_o,
    output logic [      31:0] captures_o
);

  // ---------------------------------------------------------------------------
  // Chain geometry
  // ---------------------------------------------------------------------------
  function automatic int unsigned chain_length(int unsigned chain);
    return MaxLen - ((5 * chain) % 11);
  endfunction

  function automatic int unsigned cell_count();
    int unsigned total = 0;
    for (int unsigned c = 0; c < NumChains; c++) total += chain_length(c);
    return total;
  endfunction

  localparam int unsigned NumCells = cell_count();

  typedef enum logic [2:0] {
    FaultNone     = 3'd0,
    FaultStuck0   = 3'd1,
    FaultStuck1   = 3'd2,
    FaultSlowRise = 3'd3,
    FaultSlowFall = 3'd4,
    FaultBroken   = 3'd5
  } fault_kind_e;

  typedef struct packed {
    fault_kind_e kind;
    logic [19:0] site;
    logic [7:0]  chain;
    logic [9:0]  position;
  } fault_t;

  logic        [MaxLen-1:0] chain_q      [NumChains];
  int unsigned              cell_chain   [ NumCells];
  int unsigned              cell_position[ NumCells];
  int unsigned              chain_start  [NumChains];

  initial begin
    automatic int unsigned flat = 0;
    if (MaxLen < 11) $fatal(1, "%m: MaxLen must be 11 or more");
    for (int unsigned c = 0; c < NumChains; c++) begin
      chain_start[c] = flat;
      for (int unsigned j = 0; j < chain_length(c); j++) begin
        cell_chain[flat]    = c;
        cell_position[flat] = j;
        flat++;
      end
    end
  end

  for (genvar c = 0; c < NumChains; c++) begin : g_out
    assign chain_so_o[c] = chain_q[c][MaxLen-1-((5*c)%11)];
  end

  assign probe_cells_o = chain_q[probe_chain_i];

  // ---------------------------------------------------------------------------
  // Fault table
  // ---------------------------------------------------------------------------
  fault_t  faults [NumFaults];
  realtime changed_at [NumFaults];
  logic    changed_from [NumFaults];

  initial begin
    for (int k = 0; k < NumFaults; k++) begin
      faults[k]     = '0;
      changed_at[k] = -1.0;
    end
  end

  always @(posedge clk_i) begin
    if (fault_we_i) begin
      faults[fault_index_i] <= '{
          kind: fault_kind_e'(fault_kind_i),
          site: fault_cell_i,
          chain: fault_chain_i,
          position: fault_position_i
      };
      changed_at[fault_index_i] <= -1.0;
    end
  end

  // ---------------------------------------------------------------------------
  // Core period, for the transition faults
  // ---------------------------------------------------------------------------
  realtime core_rise;
  realtime core_period;

  initial begin
    core_rise   = -1.0;
    core_period = 0.0;
  end

  always @(posedge clk_i) begin
    if (core_rise >= 0.0) core_period = $realtime - core_rise;
    core_rise = $realtime;
  end

  // ---------------------------------------------------------------------------
  // X values
  // ---------------------------------------------------------------------------
  logic [31:0] x_state;

  initial x_state = 32'h1;

  always @(x_seed_i) x_state = (x_seed_i == '0) ? 32'h1 : x_seed_i;

  function automatic logic x_value();
    if (x_literal_i) return 1'bx;
    x_state ^= x_state << 13;
    x_state ^= x_state >> 17;
    x_state ^= x_state << 5;
    return x_state[0];
  endfunction

  // ---------------------------------------------------------------------------
  // Cell access by flat number
  // ---------------------------------------------------------------------------
  function automatic logic cell_value(int unsigned flat);
    return chain_q[cell_chain[flat]][cell_position[flat]];
  endfunction

  // Value read by the logic: zero for an X chain, late for a transition fault
  function automatic logic logic_view(int unsigned flat, realtime now);
    logic value = cell_value(flat);
    if (x_chains_i[cell_chain[flat]]) return 1'b0;
    for (int k = 0; k < NumFaults; k++) begin
      if ((faults[k].kind == FaultSlowRise || faults[k].kind == FaultSlowFall)
          && faults[k].site == flat && changed_at[k] >= 0.0
          && now - changed_at[k] > core_period - 0.001
          && now - changed_at[k] < core_period + 0.001) begin
        if (faults[k].kind == FaultSlowRise && changed_from[k] === 1'b0 && value === 1'b1) begin
          value = 1'b0;
        end
        if (faults[k].kind == FaultSlowFall && changed_from[k] === 1'b1 && value === 1'b0) begin
          value = 1'b1;
        end
      end
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Shift and capture
  // ---------------------------------------------------------------------------
  logic        [MaxLen-1:0] next_q   [NumChains];
  logic                     view     [ NumCells];
  int unsigned              shifts;
  int unsigned              captures;

  assign shifts_o   = shifts;
  assign captures_o = captures;

  initial begin
    shifts   = 0;
    captures = 0;
    for (int c = 0; c < NumChains; c++) chain_q[c] = '0;
  end

  task automatic note_changes(realtime now);
    for (int k = 0; k < NumFaults; k++) begin
      if (faults[k].kind == FaultSlowRise || faults[k].kind == FaultSlowFall) begin
        int unsigned chain = cell_chain[faults[k].site];
        int unsigned position = cell_position[faults[k].site];
        if (next_q[chain][position] !== chain_q[chain][position]) begin
          changed_at[k]   = now;
          changed_from[k] = chain_q[chain][position];
        end
      end
    end
  endtask

  task automatic shift_chains(realtime now);
    for (int c = 0; c < NumChains; c++) begin
      next_q[c] = {chain_q[c][MaxLen-2:0], chain_si_i[c]};
    end
    for (int k = 0; k < NumFaults; k++) begin
      if (faults[k].kind == FaultBroken) next_q[faults[k].chain][faults[k].position] = 1'b0;
    end
    note_changes(now);
    for (int c = 0; c < NumChains; c++) chain_q[c] <= next_q[c];
    shifts++;
  endtask

  task automatic capture_cells(realtime now);
    for (int unsigned i = 0; i < NumCells; i++) view[i] = logic_view(i, now);
    for (int c = 0; c < NumChains; c++) next_q[c] = chain_q[c];
    for (int unsigned i = 0; i < NumCells; i++) begin
      logic value;
      if (x_chains_i[cell_chain[i]]) begin
        value = x_value();
      end else begin
        value = view[i] ^ view[(i+1)%NumCells] ^ (view[(7*i+3)%NumCells] & view[(13*i+5)%NumCells]);
      end
      next_q[cell_chain[i]][cell_position[i]] = value;
    end
    for (int k = 0; k < NumFaults; k++) begin
      if (faults[k].kind == FaultStuck0 || faults[k].kind == FaultStuck1) begin
        next_q[cell_chain[faults[k].site]][cell_position[faults[k].site]] =
            (faults[k].kind == FaultStuck1);
      end
    end
    note_changes(now);
    for (int c = 0; c < NumChains; c++) chain_q[c] <= next_q[c];
    captures++;
  endtask

  // The chains update with nonblocking assignments, so the compactor sees
  // the outputs from before the edge like any flop on the scan clock.
  logic se_sampled;
  logic tm_sampled;

  always @(posedge scan_clk_i or negedge slice_rst_ni) begin
    if (!slice_rst_ni) begin
      for (int c = 0; c < NumChains; c++) chain_q[c] <= '0;
      for (int k = 0; k < NumFaults; k++) changed_at[k] = -1.0;
    end else begin
      se_sampled = scan_en_i;
      tm_sampled = test_mode_i;
      if (tm_sampled === 1'b1) begin
        if (se_sampled === 1'b1) begin
          shift_chains($realtime);
        end else if (se_sampled === 1'b0) begin
          capture_cells($realtime);
        end else begin
          $error("%m: scan enable unknown at a scan clock edge");
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Quiesce responder: acknowledges after a number of functional pulses
  // ---------------------------------------------------------------------------
  int unsigned pulses;
  logic        ack;

  initial begin
    pulses = 0;
    ack    = 1'b0;
  end

  assign quiesce_ack_o    = ack;
  assign quiesce_pulses_o = pulses;

  always @(posedge quiesce_req_i) pulses = 0;

  always @(posedge scan_clk_i) begin
    if (quiesce_req_i === 1'b1 && !ack && test_mode_i === 1'b0) pulses++;
  end

  // The acknowledge rises in the low phase, away from the core's sampling edge
  always @(negedge scan_clk_i or negedge quiesce_req_i) begin
    if (quiesce_req_i !== 1'b1) begin
      ack = 1'b0;
    end else if (quiesce_delay_i != 0 && pulses >= quiesce_delay_i) begin
      ack = 1'b1;
    end
  end

endmodule

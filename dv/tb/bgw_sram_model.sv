// =============================================================================
// bgw_sram_model.sv
// SRAM macro model with spares, repair register and faults
// =============================================================================

module bgw_sram_model #(
  parameter int unsigned  Words    = 1024,
  parameter int unsigned  Bits     = 144,
  parameter int unsigned  ReadLat  = 1,
  localparam int unsigned AddrW    = $clog2(Words),
  localparam int unsigned RepW     = 76,
  localparam int unsigned FaultIdW = 6,
  localparam int unsigned PhysW    = 10
) (
  input  logic                clk_i,

  // Array port
  input  logic                ce_i,
  input  logic                we_i,
  input  logic [AddrW-1:0]    addr_i,
  input  logic [Bits-1:0]     wdata_i,
  output logic [Bits-1:0]     rdata_o,

  // Repair register
  input  logic                rep_sin_i,
  input  logic                rep_shift_i,
  input  logic                rep_update_i,
  output logic                rep_sout_o,
  output logic [RepW-1:0]     rep_reg_o,
  output logic [RepW-1:0]     rep_active_o,

  // Fault table, array clear and array scrub
  input  logic                clear_i,
  input  logic                scrub_i,
  input  logic                fault_we_i,
  input  logic [FaultIdW-1:0] fault_index_i,
  input  logic [3:0]          fault_kind_i,
  input  logic [PhysW-1:0]    fault_row_i,
  input  logic [PhysW-1:0]    fault_col_i,
  input  logic [PhysW-1:0]    fault_arow_i,
  input  logic [PhysW-1:0]    fault_acol_i,
  input  logic [3:0]          fault_param_i
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned Mux       = 4;
  localparam int unsigned Rows      = Words / Mux;
  localparam int unsigned Spares    = 4;
  localparam int unsigned PhysRows  = Rows + Spares;
  localparam int unsigned Width     = Bits + Spares;
  localparam int unsigned NumFaults = 1 << FaultIdW;
  localparam int unsigned RowSlotW  = 10;
  localparam int unsigned IoSlotW   = 9;
  localparam int unsigned IoBase    = Spares * RowSlotW;

  // Fault kinds
  localparam logic [3:0] KindNone     = 4'd0;
  localparam logic [3:0] KindStuck0   = 4'd1;
  localparam logic [3:0] KindStuck1   = 4'd2;
  localparam logic [3:0] KindTransUp  = 4'd3;
  localparam logic [3:0] KindTransDn  = 4'd4;
  localparam logic [3:0] KindCoupling = 4'd5;
  localparam logic [3:0] KindDecoder  = 4'd6;
  localparam logic [3:0] KindReadWr   = 4'd7;

  // A physical word holds one mux position of one physical row, so bit b of
  // word (row, mux) is physical column 4 * b + mux. Spare I/O k is bit Bits + k.
  bit [Width-1:0] mem [PhysRows * Mux];

  // ---------------------------------------------------------------------------
  // Repair register
  // ---------------------------------------------------------------------------
  bit [RepW-1:0] rep_q;
  bit [RepW-1:0] active_q;

  always @(posedge clk_i) begin
    if (rep_update_i) active_q <= rep_q;
    if (rep_shift_i) rep_q <= {rep_sin_i, rep_q[RepW-1:1]};
  end

  assign rep_sout_o   = rep_q[0];
  assign rep_reg_o    = rep_q;
  assign rep_active_o = active_q;

  // Winning slots
  logic [Spares-1:0]           row_win;
  logic [Spares-1:0][8:0]      row_addr;
  logic [Spares-1:0]           io_win;
  logic [Spares-1:0][7:0]      io_addr;
  logic [Bits-1:0]             io_redir;

  always_comb begin
    for (int k = 0; k < Spares; k++) begin
      row_addr[k] = active_q[RowSlotW*k+:9];
      io_addr[k]  = active_q[IoBase+IoSlotW*k+:8];
      row_win[k]  = active_q[RowSlotW*k+9];
      io_win[k]   = active_q[IoBase+IoSlotW*k+8];
    end
    for (int k = 0; k < Spares; k++) begin
      for (int j = k + 1; j < Spares; j++) begin
        if (active_q[RowSlotW*j+9] && row_addr[j] == row_addr[k]) row_win[k] = 1'b0;
        if (active_q[IoBase+IoSlotW*j+8] && io_addr[j] == io_addr[k]) io_win[k] = 1'b0;
      end
    end
    io_redir = '0;
    for (int k = 0; k < Spares; k++) begin
      if (io_win[k] && io_addr[k] < Bits) io_redir[io_addr[k]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Fault table
  // ---------------------------------------------------------------------------
  bit [3:0]       f_kind  [NumFaults];
  bit [PhysW-1:0] f_row   [NumFaults];
  bit [PhysW-1:0] f_col   [NumFaults];
  bit [PhysW-1:0] f_arow  [NumFaults];
  bit [PhysW-1:0] f_acol  [NumFaults];
  bit [3:0]       f_param [NumFaults];
  bit             any_fault;

  // Entries at and above fault_top are empty, so the searches stop there
  bit [FaultIdW:0] fault_top;

  // Read-after-write state, valid for the cycle after the write only
  bit [NumFaults-1:0] raw_armed;
  bit [NumFaults-1:0] raw_next;
  bit                 raw_old [NumFaults];

  function automatic int unsigned map_row(input int unsigned row);
    int unsigned phys;
    phys = row;
    for (int k = 0; k < Spares; k++) begin
      if (row_win[k] && row_addr[k] == row) phys = Rows + k;
    end
    if (any_fault) begin
      for (int f = 0; f < fault_top; f++) begin
        if (f_kind[f] == KindDecoder && !f_param[f][0] && f_row[f] == phys) begin
          phys = f_arow[f];
          break;
        end
      end
    end
    return phys;
  endfunction

  // ---------------------------------------------------------------------------
  // Word write with cell and coupling faults
  // ---------------------------------------------------------------------------
  task automatic write_word(input int unsigned prow, input int unsigned mux,
                            input logic [Bits-1:0] data);
    int unsigned index;
    int unsigned bit_pos;
    int unsigned victim;
    bit [Width-1:0] old_word;
    bit [Width-1:0] new_word;
    bit [Width-1:0] wmask;
    bit             hit;
    if (prow >= PhysRows) return;
    index    = prow * Mux + mux;
    old_word = mem[index];
    new_word = old_word;
    new_word[Bits-1:0] = (data & ~io_redir) | (old_word[Bits-1:0] & io_redir);
    wmask = '0;
    wmask[Bits-1:0] = ~io_redir;
    for (int k = 0; k < Spares; k++) begin
      if (io_win[k] && io_addr[k] < Bits) begin
        new_word[Bits+k] = data[io_addr[k]];
        wmask[Bits+k]    = 1'b1;
      end
    end

    if (any_fault) begin
      for (int f = 0; f < fault_top; f++) begin
        if (f_kind[f] != KindNone && f_kind[f] != KindCoupling && f_kind[f] != KindDecoder &&
            f_row[f] == prow && f_col[f][1:0] == mux) begin
          bit_pos = f_col[f] >> 2;
          if (bit_pos < Width) begin
            unique case (f_kind[f])
              KindStuck0:  new_word[bit_pos] = 1'b0;
              KindStuck1:  new_word[bit_pos] = 1'b1;
              KindTransUp: if (!old_word[bit_pos] && new_word[bit_pos]) new_word[bit_pos] = 1'b0;
              KindTransDn: if (old_word[bit_pos] && !new_word[bit_pos]) new_word[bit_pos] = 1'b1;
              KindReadWr: begin
                if (wmask[bit_pos]) begin
                  raw_next[f] = 1'b1;
                  raw_old[f]  = old_word[bit_pos];
                end
              end
              default: ;
            endcase
          end
        end
      end
    end
    mem[index] = new_word;

    // Coupling acts after the aggressor's word has been stored
    if (any_fault) begin
      for (int f = 0; f < fault_top; f++) begin
        if (f_kind[f] == KindCoupling && f_arow[f] == prow && f_acol[f][1:0] == mux) begin
          bit_pos = f_acol[f] >> 2;
          if (bit_pos < Width && wmask[bit_pos] && old_word[bit_pos] != new_word[bit_pos]) begin
            unique case (f_param[f][1:0])
              2'd0:    hit = new_word[bit_pos];
              2'd1:    hit = !new_word[bit_pos];
              default: hit = 1'b1;
            endcase
            victim = (f_col[f] >> 2);
            if (hit && f_row[f] < PhysRows && victim < Width) begin
              index = f_row[f] * Mux + f_col[f][1:0];
              unique case (f_param[f][3:2])
                2'd0:    mem[index][victim] = !mem[index][victim];
                2'd1:    mem[index][victim] = 1'b0;
                default: mem[index][victim] = 1'b1;
              endcase
            end
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Word read with cell faults
  // ---------------------------------------------------------------------------
  function automatic logic [Bits-1:0] read_word(input int unsigned prow, input int unsigned mux);
    bit [Width-1:0] word;
    logic [Bits-1:0] data;
    int unsigned bit_pos;
    word = (prow < PhysRows) ? mem[prow*Mux+mux] : '0;
    if (any_fault) begin
      for (int f = 0; f < fault_top; f++) begin
        if (f_row[f] == prow && f_col[f][1:0] == mux) begin
          bit_pos = f_col[f] >> 2;
          if (bit_pos < Width) begin
            if (f_kind[f] == KindStuck0) word[bit_pos] = 1'b0;
            if (f_kind[f] == KindStuck1) word[bit_pos] = 1'b1;
            if (f_kind[f] == KindReadWr && raw_armed[f]) word[bit_pos] = raw_old[f];
          end
        end
      end
    end
    data = word[Bits-1:0];
    for (int k = 0; k < Spares; k++) begin
      if (io_win[k] && io_addr[k] < Bits) data[io_addr[k]] = word[Bits+k];
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Access, fault programming and clear
  // ---------------------------------------------------------------------------
  logic [Bits-1:0] rd_pipe [ReadLat];

  always @(posedge clk_i) begin
    int unsigned row;
    int unsigned mux;
    int unsigned prow;
    logic [Bits-1:0] rd_data;
    rd_data  = rd_pipe[0];
    raw_next = '0;
    if (clear_i) begin
      for (int i = 0; i < PhysRows * Mux; i++) mem[i] = '0;
      for (int f = 0; f < NumFaults; f++) f_kind[f] = KindNone;
      any_fault = 1'b0;
      fault_top = 0;
    end else begin
      if (fault_we_i) begin
        f_kind[fault_index_i]  = fault_kind_i;
        f_row[fault_index_i]   = fault_row_i;
        f_col[fault_index_i]   = fault_col_i;
        f_arow[fault_index_i]  = fault_arow_i;
        f_acol[fault_index_i]  = fault_acol_i;
        f_param[fault_index_i] = fault_param_i;
        any_fault = 1'b0;
        fault_top = 0;
        for (int f = 0; f < NumFaults; f++) begin
          if (f_kind[f] != KindNone) begin
            any_fault = 1'b1;
            fault_top = (FaultIdW + 1)'(f + 1);
          end
        end
      end
      if (ce_i) begin
        row  = addr_i >> 2;
        mux  = addr_i & 2'd3;
        prow = map_row(row);
        if (we_i) begin
          write_word(prow, mux, wdata_i);
          if (any_fault) begin
            for (int f = 0; f < fault_top; f++) begin
              if (f_kind[f] == KindDecoder && f_param[f][0] && f_row[f] == prow) begin
                write_word(f_arow[f], mux, wdata_i);
              end
            end
          end
        end else begin
          rd_data = read_word(prow, mux);
        end
      end

      // The scrub follows the access, so the array is zero after the edge
      if (scrub_i) begin
        for (int i = 0; i < PhysRows * Mux; i++) mem[i] = '0;
      end
    end
    raw_armed = raw_next;
    rd_pipe[0] <= rd_data;
    for (int i = 1; i < ReadLat; i++) rd_pipe[i] <= rd_pipe[i-1];
  end

  assign rdata_o = rd_pipe[ReadLat-1];

endmodule

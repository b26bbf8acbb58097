// =============================================================================
// bgw_fuse_model.sv
// Fuse array model with read, program and backdoor ports
// =============================================================================

module bgw_fuse_model #(
    parameter int unsigned RdLatency = 3,
    parameter int unsigned PgLatency = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        rd_req_i,
    input  logic [ 6:0] rd_addr_i,
    output logic        rd_ack_o,
    output logic [31:0] rd_data_o,

    input  logic        pg_req_i,
    input  logic [ 6:0] pg_addr_i,
    input  logic [31:0] pg_data_i,
    output logic        pg_ack_o,

    input  logic        bd_we_i,
    input  logic [ 6:0] bd_addr_i,
    input  logic [31:0] bd_data_i,
    input  logic        bd_refuse_we_i,
    input  logic [31:0] bd_refuse_i,
    output logic [31:0] bd_rdata_o
);

  localparam int unsigned Words = 128;
  localparam int unsigned CountW = 8;

  // ---------------------------------------------------------------------------
  // Store
  // ---------------------------------------------------------------------------
  // The store and its refuse masks are non-volatile, so no reset touches them.
  // A blank array reads as all zeros.
  logic [31:0] store [Words];
  logic [31:0] refuse[Words];

  initial begin
    for (int i = 0; i < Words; i++) begin
      store[i]  = '0;
      refuse[i] = '0;
    end
  end

  assign bd_rdata_o = store[bd_addr_i];

  // ---------------------------------------------------------------------------
  // Handshake state
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    Idle,
    Read,
    Program
  } state_e;

  state_e              state_q;
  logic   [CountW-1:0] count_q;
  logic   [       6:0] addr_q;
  logic   [      31:0] data_q;
  logic                rd_ack_q;
  logic                pg_ack_q;
  logic   [      31:0] rd_data_q;
  logic                rd_done;
  logic                pg_done;

  // The count is loaded with the latency minus one at the edge that takes the
  // request, and the ack is raised as it reaches one, so the requester sees
  // the ack exactly the latency in cycles after that edge.
  assign rd_done = (state_q == Read) && (count_q == CountW'(1));
  assign pg_done = (state_q == Program) && (count_q == CountW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= Idle;
      count_q   <= '0;
      addr_q    <= '0;
      data_q    <= '0;
      rd_ack_q  <= 1'b0;
      pg_ack_q  <= 1'b0;
      rd_data_q <= '0;
    end else begin
      rd_ack_q <= rd_done;
      pg_ack_q <= pg_done;

      unique case (state_q)
        Idle: begin
          // The request still high at the ack edge is the one being acked
          if (!rd_ack_q && !pg_ack_q) begin
            if (rd_req_i) begin
              state_q <= Read;
              addr_q  <= rd_addr_i;
              count_q <= CountW'(RdLatency - 1);
            end else if (pg_req_i) begin
              state_q <= Program;
              addr_q  <= pg_addr_i;
              data_q  <= pg_data_i;
              count_q <= CountW'(PgLatency - 1);
            end
          end
        end
        Read, Program: begin
          count_q <= count_q - 1'b1;
          if (count_q == CountW'(1)) begin
            state_q <= Idle;
          end
        end
        default: state_q <= Idle;
      endcase

      if (rd_done) begin
        rd_data_q <= store[addr_q];
      end
    end
  end

  // Data is driven only with its ack, so a reader that samples outside the
  // ack cycle picks up unknowns instead of a plausible word.
  assign rd_ack_o  = rd_ack_q;
  assign rd_data_o = rd_ack_q ? rd_data_q : 'x;
  assign pg_ack_o  = pg_ack_q;

  // ---------------------------------------------------------------------------
  // Store writes
  // ---------------------------------------------------------------------------
  // A program lands in the store at the edge that raises its ack. A backdoor
  // write to the same word in that cycle overwrites it.
  always @(posedge clk_i) begin
    if (pg_done) begin
      store[addr_q] <= store[addr_q] | (data_q & ~refuse[addr_q]);
    end
    if (bd_we_i) begin
      store[bd_addr_i] <= bd_data_i;
    end
    if (bd_refuse_we_i) begin
      refuse[bd_addr_i] <= bd_refuse_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Port protocol checks
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Counted as well as reported, because a cocotb run does not fail on $error
  int unsigned protocol_errors = 0;

  logic rd_open;
  logic pg_open;

  // A request is open from the edge that takes it up to its ack edge
  assign rd_open = (state_q == Read) || rd_ack_q;
  assign pg_open = (state_q == Program) || pg_ack_q;

  ReqKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({rd_req_i, pg_req_i}))
  else begin
    protocol_errors++;
    $error("%m: fuse request is unknown");
  end

  OneKind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_req_i && pg_req_i))
  else begin
    protocol_errors++;
    $error("%m: read and program requests raised together");
  end

  RdHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_open |-> rd_req_i)
  else begin
    protocol_errors++;
    $error("%m: read request dropped before its ack");
  end

  RdStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                             (rd_open && rd_req_i) |-> (rd_addr_i == addr_q))
  else begin
    protocol_errors++;
    $error("%m: read address changed while the request was open");
  end

  PgHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pg_open |-> pg_req_i)
  else begin
    protocol_errors++;
    $error("%m: program request dropped before its ack");
  end

  PgStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                             (pg_open && pg_req_i) |->
                             ((pg_addr_i == addr_q) && (pg_data_i == data_q)))
  else begin
    protocol_errors++;
    $error("%m: program address or data changed while the request was open");
  end

  RdThenPg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_open |-> !pg_req_i)
  else begin
    protocol_errors++;
    $error("%m: program request raised while a read was open");
  end

  PgThenRd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pg_open |-> !rd_req_i)
  else begin
    protocol_errors++;
    $error("%m: read request raised while a program was open");
  end

  RdAddrKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_i |-> !$isunknown(rd_addr_i))
  else begin
    protocol_errors++;
    $error("%m: read address is unknown");
  end

  PgKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pg_req_i |-> !$isunknown(
      {pg_addr_i, pg_data_i}
  ))
  else begin
    protocol_errors++;
    $error("%m: program address or data is unknown");
  end
`endif

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  initial begin
    if (RdLatency < 2 || RdLatency > 200 || PgLatency < 2 || PgLatency > 200) begin
      $error("%m: latencies must lie between 2 and 200 cycles");
    end
  end

endmodule

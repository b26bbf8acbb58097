// =============================================================================
// bgw_march_order_check.sv
// March engine operation order against the specification
// =============================================================================

`include "bgw_assert.svh"

module bgw_march_order_check
  import bgw_pkg::*;
#(
    parameter int unsigned DataDepth = 64,
    parameter int unsigned TagDepth  = 128
) (
    input logic clk_i,
    input logic rst_ni,

    // Program, sampled in the first cycle under proof
    input bgw_elem_t [NumElems-1:0] prog_i,
    input logic      [ElemIdxW-1:0] last_elem_i,
    input logic      [  NumBgs-1:0] bg_mask_i,

    // Session control
    input  logic              start_valid_i,
    output logic              start_ready_o,
    input  logic [GroupW-1:0] start_group_i,
    input  logic              abort_i,

    // Watched word and element, sampled like the program
    input logic [   AddrW-1:0] watch_addr_i,
    input logic [ElemIdxW-1:0] watch_elem_i,

    output bgw_test_req_t req_o,
    output logic [31:0] checks_o,
    output logic [31:0] errors_o
);

  localparam int unsigned MaxDepth = (DataDepth > TagDepth) ? DataDepth : TagDepth;
  localparam int unsigned PosW = $clog2(MaxDepth);

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  bgw_elem_t [NumElems-1:0] prog;
  logic      [ElemIdxW-1:0] last_elem;
  logic      [  NumBgs-1:0] bg_mask;
  logic      [   AddrW-1:0] watch_addr;
  logic      [ElemIdxW-1:0] watch_elem;
  logic                     busy;

  bgw_march #(
      .DataDepth(DataDepth),
      .TagDepth (TagDepth)
  ) u_march (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .prog_i       (prog),
      .last_elem_i  (last_elem),
      .bg_mask_i    (bg_mask),
      .start_valid_i(start_valid_i),
      .start_ready_o(start_ready_o),
      .start_group_i(start_group_i),
      .abort_i      (abort_i),
      .req_o        (req_o),
      .busy_o       (busy)
  );

  // ---------------------------------------------------------------------------
  // Operation stream of the specification
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [NumBgs-1:0]   bg_left;
    logic [1:0]          bg;
    logic [ElemIdxW-1:0] elem;
    logic [PosW-1:0]     pos;
    logic [OpIdxW-1:0]   op;
  } place_t;

  // Backgrounds run in ascending bit order
  function automatic logic [1:0] lowest_bit(input logic [NumBgs-1:0] mask);
    for (int bg = 0; bg < NumBgs; bg++) begin
      if (mask[bg]) begin
        return 2'(bg);
      end
    end
    return 2'd0;
  endfunction

  function automatic int unsigned depth_of(input logic [GroupW-1:0] group);
    return (group == GroupW'(TagGroup)) ? TagDepth : DataDepth;
  endfunction

  // Word address at position pos of an element
  function automatic logic [AddrW-1:0] spec_addr(input int unsigned pos, input bgw_dir_e dir,
                                                 input bgw_order_e order, input int unsigned n);
    int unsigned j;
    int unsigned rows;
    j    = (dir == DirDown) ? (n - 1 - pos) : pos;
    rows = n / 4;
    unique case (order)
      OrderRowFast:    return AddrW'((j % rows) * 4 + j / rows);
      OrderComplement: return AddrW'(((j % 2) == 0) ? (j / 2) : ((n - 1) - j / 2));
      default:         return AddrW'(j);
    endcase
  endfunction

  // Position of word addr in an element, the inverse of spec_addr
  function automatic int unsigned spec_pos(input int unsigned addr, input bgw_dir_e dir,
                                           input bgw_order_e order, input int unsigned n);
    int unsigned j;
    int unsigned rows;
    rows = n / 4;
    unique case (order)
      OrderRowFast:    j = (addr % 4) * rows + addr / 4;
      OrderComplement: j = (addr < n / 2) ? (2 * addr) : (2 * (n - 1 - addr) + 1);
      default:         j = addr;
    endcase
    return (dir == DirDown) ? (n - 1 - j) : j;
  endfunction

  // ---------------------------------------------------------------------------
  // Free constants
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  logic                     init_q = 1'b1;
  bgw_elem_t [NumElems-1:0] prog_q;
  logic      [ElemIdxW-1:0] last_elem_q;
  logic      [  NumBgs-1:0] bg_mask_q;
  logic      [   AddrW-1:0] watch_addr_q;
  logic      [ElemIdxW-1:0] watch_elem_q;

  always_ff @(posedge clk_i) begin
    init_q       <= 1'b0;
    prog_q       <= prog;
    last_elem_q  <= last_elem;
    bg_mask_q    <= bg_mask;
    watch_addr_q <= watch_addr;
    watch_elem_q <= watch_elem;
  end

  assign prog       = init_q ? prog_i : prog_q;
  assign last_elem  = init_q ? last_elem_i : last_elem_q;
  assign bg_mask    = init_q ? bg_mask_i : bg_mask_q;
  assign watch_addr = init_q ? watch_addr_i : watch_addr_q;
  assign watch_elem = init_q ? watch_elem_i : watch_elem_q;
`else
  assign prog       = prog_i;
  assign last_elem  = last_elem_i;
  assign bg_mask    = bg_mask_i;
  assign watch_addr = watch_addr_i;
  assign watch_elem = watch_elem_i;
`endif

  // ---------------------------------------------------------------------------
  // Reference position
  // ---------------------------------------------------------------------------
  // in_session_q says that req_o showed an operation that was not the last,
  // so this cycle must show the next one, or the abort marker.
  logic                     in_session_q;
  place_t                   place_q;
  logic        [GroupW-1:0] group_q;
  logic                     abort_prev_q;
  logic        [       1:0] count_q;

  place_t                   first;
  place_t                   expect_place;
  place_t                   next_place;
  bgw_elem_t                elem;
  int unsigned              depth;
  logic                     op_last;
  logic                     pos_last;
  logic                     elem_last;
  logic                     session_last;

  always_comb begin
    first         = '0;
    first.bg      = lowest_bit(bg_mask);
    first.bg_left = bg_mask & ~(NumBgs'(1) << lowest_bit(bg_mask));
  end

  assign expect_place = in_session_q ? place_q : first;
  assign elem         = prog[expect_place.elem];
  assign depth        = depth_of(req_o.group);
  assign op_last      = expect_place.op == elem.last_op;
  assign pos_last     = 32'(expect_place.pos) == depth - 1;
  assign elem_last    = expect_place.elem == last_elem;
  assign session_last = op_last && pos_last && elem_last && (expect_place.bg_left == '0);

  always_comb begin
    next_place = expect_place;
    if (!op_last) begin
      next_place.op = expect_place.op + OpIdxW'(1);
    end else begin
      next_place.op = '0;
      if (!pos_last) begin
        next_place.pos = expect_place.pos + PosW'(1);
      end else begin
        next_place.pos = '0;
        if (!elem_last) begin
          next_place.elem = expect_place.elem + ElemIdxW'(1);
        end else begin
          next_place.elem = '0;
          next_place.bg = lowest_bit(expect_place.bg_left);
          next_place.bg_left =
              expect_place.bg_left & ~(NumBgs'(1) << lowest_bit(expect_place.bg_left));
        end
      end
    end
  end

  // Watched word in the watched element
  logic                    watch_hit;
  logic                    watch_start;
  logic                    watch_end;
  logic        [      1:0] count_now;
  logic        [      1:0] count_expect;
  logic        [AddrW-1:0] expect_addr;
  int unsigned             expect_pos;

  assign expect_addr = spec_addr(32'(expect_place.pos), elem.dir, elem.order, depth);
  assign expect_pos = spec_pos(32'(watch_addr), elem.dir, elem.order, depth);
  assign watch_hit   = req_o.valid && (expect_place.elem == watch_elem) &&
      (expect_place.op == '0) && (req_o.addr == watch_addr);
  assign watch_start = req_o.valid && (expect_place.elem == watch_elem) &&
      (expect_place.pos == '0) && (expect_place.op == '0);
  assign watch_end = req_o.valid && (expect_place.elem == watch_elem) && pos_last && op_last;
  assign count_now = (watch_start ? 2'd0 : count_q) + {1'b0, watch_hit};
  assign count_expect = (32'(watch_addr) < depth) ? 2'd1 : 2'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_session_q <= 1'b0;
      place_q      <= '0;
      group_q      <= '0;
      abort_prev_q <= 1'b0;
      count_q      <= '0;
    end else begin
      in_session_q <= req_o.valid && !req_o.eos;
      place_q      <= next_place;
      group_q      <= req_o.group;
      abort_prev_q <= abort_i;
      if (req_o.valid) begin
        count_q <= (count_now == 2'd3) ? 2'd3 : count_now;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic chk_no_bubble;
  logic chk_group;
  logic chk_addr;
  logic chk_op;
  logic chk_bg;
  logic chk_marker;
  logic chk_empty;
  logic chk_index;
  logic chk_once;

  assign chk_no_bubble = !in_session_q || req_o.valid || (req_o.eos && req_o.abort && abort_prev_q);
  assign chk_group = !in_session_q || (req_o.active && (req_o.group == group_q));
  assign chk_addr = !req_o.valid || (req_o.addr == expect_addr);
  assign chk_op        = !req_o.valid || ((req_o.write == elem.ops[expect_place.op].write) &&
                                          (req_o.inverse == elem.ops[expect_place.op].inverse));
  assign chk_bg = !req_o.valid || (req_o.bg == bgw_bg_e'(expect_place.bg));
  assign chk_marker = !req_o.valid || (req_o.active && (req_o.eos == session_last));
  assign chk_empty = !req_o.valid || (bg_mask != '0);
  assign chk_index = !watch_hit || (32'(expect_place.pos) == expect_pos);
  assign chk_once = !watch_end || (count_now == count_expect);

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic              start_wait_q;
  logic [GroupW-1:0] start_group_q;

  always_ff @(posedge clk_i) begin
    start_wait_q  <= start_valid_i && !start_ready_o && !abort_i;
    start_group_q <= start_group_i;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (start_group_i <= GroupW'(TagGroup));
    if (!init_q && start_wait_q) begin
      assume (start_valid_i && (start_group_i == start_group_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  // The engine's stage token must hold the reference's next place, and the
  // reference must stay inside the program, so that k-induction closes.
  place_t                   stage_place;
  logic        [GroupW-1:0] stage_group;
  logic                     stage_matches;
  logic                     place_in_range;
  logic                     count_consistent;
  logic        [NumBgs-1:0] above_bg;
  int unsigned              held_depth;
  int unsigned              watch_pos;

  assign stage_place = (req_o.valid && !req_o.eos) ? next_place : first;
  assign stage_group = (req_o.valid && !req_o.eos) ? req_o.group : u_march.token_q.group;

  assign stage_matches =
      (u_march.token_q.empty == (bg_mask == '0)) &&
      (u_march.token_q.group == stage_group) &&
      (u_march.token_q.tag == (stage_group == GroupW'(TagGroup))) &&
      (stage_group <= GroupW'(TagGroup)) &&
      (u_march.token_q.bg == stage_place.bg) &&
      (u_march.token_q.bg_left == stage_place.bg_left) &&
      (u_march.token_q.elem_idx == stage_place.elem) &&
      (u_march.token_q.next_idx ==
       ((stage_place.elem == last_elem) ? '0 : stage_place.elem + ElemIdxW'(1))) &&
      (u_march.token_q.elem == prog[stage_place.elem]) &&
      (u_march.token_q.word == AddrW'(stage_place.pos)) &&
      (u_march.token_q.op == stage_place.op);

  assign above_bg = ~((NumBgs'(2) << place_q.bg) - NumBgs'(1));
  assign held_depth = depth_of(group_q);
  assign watch_pos = spec_pos(
      32'(watch_addr), prog[watch_elem].dir, prog[watch_elem].order, held_depth
  );

  assign place_in_range =
      (32'(place_q.pos) < held_depth) &&
      (place_q.op <= prog[place_q.elem].last_op) &&
      (place_q.elem <= last_elem) &&
      bg_mask[place_q.bg] &&
      (place_q.bg_left == (bg_mask & above_bg)) &&
      (group_q <= GroupW'(TagGroup));

  assign count_consistent = (place_q.elem != watch_elem) ||
      ((place_q.pos == '0) && (place_q.op == '0)) ||
      (count_q == (((32'(watch_addr) < held_depth) &&
                    ((watch_pos < 32'(place_q.pos)) ||
                     ((watch_pos == 32'(place_q.pos)) && (place_q.op != '0)))) ? 2'd1 : 2'd0));

  StageToken_A :
  assert property (@(posedge clk_i) init_q || !(req_o.valid && !req_o.eos) ||
                                  (u_march.run_q && stage_matches));
  FirstToken_A :
  assert property (@(posedge clk_i) init_q || (req_o.valid && !req_o.eos) ||
                                  !u_march.run_q || stage_matches);
  NextElem_A :
  assert property (@(posedge clk_i) init_q || !u_march.run_q ||
                                (u_march.token_q.word < AddrW'(2)) ||
                                (u_march.next_elem_q == prog[u_march.token_q.next_idx]));
  Pending_A :
  assert property (@(posedge clk_i) init_q ||
                               (u_march.pend_group_q <= GroupW'(TagGroup)) &&
                               (!u_march.pend_q || u_march.run_q));
  PlaceRange_A :
  assert property (@(posedge clk_i) init_q || !in_session_q || place_in_range);
  Count_A :
  assert property (@(posedge clk_i) init_q || !in_session_q || count_consistent);

  // ---------------------------------------------------------------------------
  // Proof obligations
  // ---------------------------------------------------------------------------
  NoBubble_A :
  assert property (@(posedge clk_i) init_q || chk_no_bubble);
  GroupHeld_A :
  assert property (@(posedge clk_i) init_q || chk_group);
  Addr_A :
  assert property (@(posedge clk_i) init_q || chk_addr);
  Op_A :
  assert property (@(posedge clk_i) init_q || chk_op);
  Bg_A :
  assert property (@(posedge clk_i) init_q || chk_bg);
  Marker_A :
  assert property (@(posedge clk_i) init_q || chk_marker);
  EmptyMask_A :
  assert property (@(posedge clk_i) init_q || chk_empty);
  Index_A :
  assert property (@(posedge clk_i) init_q || chk_index);
  Once_A :
  assert property (@(posedge clk_i) init_q || chk_once);

  // Reachability of a whole element, so the proof is not vacuous
  WatchEnd_C :
  cover property (@(posedge clk_i) !init_q && watch_end && (count_now == 2'd1) &&
                              (elem.dir == DirDown) && (elem.order == OrderComplement) &&
                              (expect_place.elem != '0));

  assign checks_o = '0;
  assign errors_o = '0;
`else
  // ---------------------------------------------------------------------------
  // Concurrent form for simulation
  // ---------------------------------------------------------------------------
  // Counters read by the testbench, so a failed check fails the test
  logic [31:0] checks_q = '0;
  logic [31:0] errors_q = '0;

  always @(posedge clk_i) begin
    if (rst_ni && req_o.valid) begin
      checks_q <= checks_q + 32'd1;
    end
  end

  `define BGW_CHECK(name, prop) \
    name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
      else begin errors_q <= errors_q + 32'd1; $error("%m: assertion %s failed", `"name`"); end

  `BGW_CHECK(NoBubble_A, req_o.valid && !req_o.eos |=> req_o.valid || (req_o.abort && $past
                         (abort_i)))
  `BGW_CHECK(GroupHeld_A, req_o.active && !req_o.eos |=> req_o.active && $stable(req_o.group))
  `BGW_CHECK(Addr_A, req_o.valid |-> req_o.addr == expect_addr)
  `BGW_CHECK(
      Op_A,
      req_o.valid |-> req_o.write == elem.ops[expect_place.op].write && req_o.inverse == elem.ops[expect_place.op].inverse)
  `BGW_CHECK(Bg_A, req_o.valid |-> req_o.bg == bgw_bg_e'(expect_place.bg))
  `BGW_CHECK(Marker_A, req_o.valid |-> req_o.eos == session_last)
  `BGW_CHECK(EmptyMask_A, req_o.valid |-> bg_mask != '0)
  `BGW_CHECK(Index_A, watch_hit |-> 32'(expect_place.pos) == expect_pos)
  `BGW_CHECK(Once_A, watch_end |-> count_now == count_expect)

  `undef BGW_CHECK

  assign checks_o = checks_q;
  assign errors_o = errors_q;
`endif

endmodule

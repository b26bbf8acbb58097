// =============================================================================
// bgw_march.sv
// Microcoded March engine, one operation per cycle
// =============================================================================

`include "bgw_assert.svh"

module bgw_march
  import bgw_pkg::*;
#(
    parameter int unsigned DataDepth = DataWords,
    parameter int unsigned TagDepth  = TagWords
) (
    input logic clk_i,
    input logic rst_ni,

    // Program
    input bgw_elem_t [NumElems-1:0] prog_i,
    input logic      [ElemIdxW-1:0] last_elem_i,
    input logic      [  NumBgs-1:0] bg_mask_i,

    // Session control
    input  logic              start_valid_i,
    output logic              start_ready_o,
    input  logic [GroupW-1:0] start_group_i,
    input  logic              abort_i,

    // Test request
    output bgw_test_req_t req_o,
    output logic          busy_o
);

  // ---------------------------------------------------------------------------
  // Word orders
  // ---------------------------------------------------------------------------
  localparam int unsigned DataAddrW = $clog2(DataDepth);
  localparam int unsigned TagAddrW = $clog2(TagDepth);
  localparam logic [AddrW-1:0] DataMask = AddrW'(DataDepth - 1);
  localparam logic [AddrW-1:0] TagMask = AddrW'(TagDepth - 1);
  localparam int unsigned BgIdxW = $clog2(NumBgs);

  // Depths are powers of two from 8 words up to the address range
  localparam bit DataDepthOk = (DataDepth >= 8) && (DataDepth <= (1 << AddrW)) &&
      ((DataDepth & (DataDepth - 1)) == 0);
  localparam bit TagDepthOk = (TagDepth >= 8) && (TagDepth <= (1 << AddrW)) &&
      ((TagDepth & (TagDepth - 1)) == 0);

  if (!DataDepthOk || !TagDepthOk) begin : g_depth_check
    $error("DataDepth and TagDepth must be powers of two from 8 to 2**AddrW");
  end

  // Word address at one position of an element
  function automatic logic [AddrW-1:0] word_addr(input logic [AddrW-1:0] word, input bgw_dir_e dir,
                                                 input bgw_order_e order, input logic tag);
    logic [AddrW-1:0] mask;
    logic [AddrW-1:0] index;
    logic [AddrW-1:0] addr;

    mask  = tag ? TagMask : DataMask;
    index = (dir == DirDown) ? (word ^ mask) : word;

    unique case (order)
      OrderRowFast: begin
        if (tag) begin
          addr = ((index << MuxW) | (index >> (TagAddrW - MuxW))) & TagMask;
        end else begin
          addr = ((index << MuxW) | (index >> (DataAddrW - MuxW))) & DataMask;
        end
      end
      OrderComplement: begin
        addr = (index >> 1) ^ (index[0] ? mask : '0);
      end
      default: begin
        addr = index;
      end
    endcase
    return addr;
  endfunction

  // Lowest background left in a mask
  function automatic logic [BgIdxW-1:0] lowest_bg(input logic [NumBgs-1:0] mask);
    logic [BgIdxW-1:0] index;

    index = '0;
    for (int bg = NumBgs - 1; bg >= 0; bg--) begin
      if (mask[bg]) begin
        index = BgIdxW'(bg);
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer token
  // ---------------------------------------------------------------------------
  // A token is one operation of a session: its place in the program and the
  // session it belongs to. An empty background mask gives a session whose
  // only token is its marker.
  typedef struct packed {
    logic                empty;
    logic [GroupW-1:0]   group;
    logic                tag;
    logic [BgIdxW-1:0]   bg;
    logic [NumBgs-1:0]   bg_left;
    logic [ElemIdxW-1:0] elem_idx;
    logic [ElemIdxW-1:0] next_idx;
    bgw_elem_t           elem;
    logic [AddrW-1:0]    word;
    logic [OpIdxW-1:0]   op;
  } token_t;

  // First token of a session on group
  function automatic token_t first_token(
      input logic [GroupW-1:0] group, input bgw_elem_t first_elem,
      input logic [ElemIdxW-1:0] last_elem, input logic [NumBgs-1:0] bg_mask);
    token_t token;

    token          = '0;
    token.empty    = bg_mask == '0;
    token.group    = group;
    token.tag      = is_tag_group(group);
    token.bg       = lowest_bg(bg_mask);
    token.bg_left  = bg_mask & (bg_mask - NumBgs'(1));
    token.next_idx = (last_elem == '0) ? '0 : ElemIdxW'(1);
    token.elem     = first_elem;
    return token;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Stage one holds the token after the one in req_q. An idle engine puts a
  // new session's first token straight into req_q.
  logic                       run_q;
  logic                       run_d;
  token_t                     token_q;
  token_t                     token_d;
  bgw_elem_t                  next_elem_q;

  logic                       pend_q;
  logic                       pend_d;
  logic          [GroupW-1:0] pend_group_q;
  logic          [GroupW-1:0] pend_group_d;

  bgw_test_req_t              req_q;
  bgw_test_req_t              req_d;

  // ---------------------------------------------------------------------------
  // Token issued in this cycle
  // ---------------------------------------------------------------------------
  logic                       start_fire;
  logic                       abort_take;
  logic                       cur_valid;
  token_t                     cur;
  logic          [ AddrW-1:0] word_mask;
  logic                       op_last;
  logic                       word_last;
  logic                       elem_last;
  logic                       bg_last;
  logic                       cur_last;
  logic                       chain;
  logic          [GroupW-1:0] chain_group;
  bgw_op_t                    op;

  assign start_ready_o = !pend_q;
  assign start_fire = start_valid_i && start_ready_o;

  assign cur_valid = run_q || start_fire;
  assign cur = run_q ? token_q : first_token(start_group_i, prog_i[0], last_elem_i, bg_mask_i);

  // A start taken in the abort cycle counts as taken before the abort
  assign abort_take = abort_i && cur_valid;

  assign word_mask = cur.tag ? TagMask : DataMask;
  assign op_last = cur.op == cur.elem.last_op;
  assign word_last = &(cur.word | ~word_mask);
  assign elem_last = cur.elem_idx == last_elem_i;
  assign bg_last = cur.bg_left == '0;
  assign cur_last = cur.empty || (op_last && word_last && elem_last && bg_last);

  // The next session follows the last token without a gap
  assign chain = run_q && cur_last && (pend_q || start_fire);
  assign chain_group = pend_q ? pend_group_q : start_group_i;

  // ---------------------------------------------------------------------------
  // Next token
  // ---------------------------------------------------------------------------
  always_comb begin
    run_d   = 1'b0;
    token_d = token_q;

    if (cur_valid && !abort_take) begin
      if (cur_last) begin
        run_d = chain;
        if (chain) begin
          token_d = first_token(chain_group, prog_i[0], last_elem_i, bg_mask_i);
        end
      end else begin
        run_d   = 1'b1;
        token_d = cur;
        if (!op_last) begin
          token_d.op = cur.op + OpIdxW'(1);
        end else begin
          token_d.op = '0;
          if (!word_last) begin
            token_d.word = cur.word + AddrW'(1);
          end else begin
            // next element, prepared while the current one ran
            token_d.word     = '0;
            token_d.elem     = next_elem_q;
            token_d.elem_idx = cur.next_idx;
            token_d.next_idx = (cur.next_idx == last_elem_i) ? '0 : cur.next_idx + ElemIdxW'(1);
            if (elem_last) begin
              token_d.bg      = lowest_bg(cur.bg_left);
              token_d.bg_left = cur.bg_left & (cur.bg_left - NumBgs'(1));
            end
          end
        end
      end
    end
  end

  // Pending start
  always_comb begin
    pend_d       = pend_q;
    pend_group_d = pend_group_q;
    if (abort_take || chain) begin
      pend_d = 1'b0;
    end else if (start_fire && run_q) begin
      pend_d       = 1'b1;
      pend_group_d = start_group_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  assign op = cur.elem.ops[cur.op];

  always_comb begin
    req_d       = '0;
    req_d.group = req_q.group;
    if (abort_take) begin
      req_d.active = 1'b1;
      req_d.group  = cur.group;
      req_d.eos    = 1'b1;
      req_d.abort  = 1'b1;
    end else if (cur_valid) begin
      req_d.active = 1'b1;
      req_d.group  = cur.group;
      req_d.eos    = cur_last;
      if (!cur.empty) begin
        req_d.valid   = 1'b1;
        req_d.write   = op.write;
        req_d.addr    = word_addr(cur.word, cur.elem.dir, cur.elem.order, cur.tag);
        req_d.bg      = bgw_bg_e'(cur.bg);
        req_d.inverse = op.inverse;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      token_q      <= '0;
      next_elem_q  <= '0;
      pend_q       <= 1'b0;
      pend_group_q <= '0;
      req_q        <= '0;
    end else begin
      run_q        <= run_d;
      token_q      <= token_d;
      next_elem_q  <= prog_i[token_q.next_idx];
      pend_q       <= pend_d;
      pend_group_q <= pend_group_d;
      req_q        <= req_d;
    end
  end

  assign req_o  = req_q;
  assign busy_o = run_q || pend_q || req_q.active;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Sessions accepted whose marker is not yet on req_o
  logic [1:0] open_q;
  logic [1:0] open_d;
  logic       start_dropped;

  assign start_dropped = abort_take && (pend_q || (start_fire && run_q));

  always_comb begin
    open_d = open_q;
    if (start_fire) begin
      open_d = open_d + 2'd1;
    end
    if (start_dropped) begin
      open_d = open_d - 2'd1;
    end
    if (req_q.eos) begin
      open_d = open_d - 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_d;
    end
  end

  `BGW_ASSERT(a_marker_once, req_o.eos |-> open_q != '0, clk_i, rst_ni)
  `BGW_ASSERT(a_open_bound, open_q <= 2'd2, clk_i, rst_ni)
  `BGW_ASSERT(a_idle_closed, !busy_o |-> open_q == '0, clk_i, rst_ni)
`endif

  // Start handshake
  `BGW_ASSUME(m_start_held, start_valid_i && !start_ready_o && !abort_i |=> start_valid_i && $stable
                            (start_group_i), clk_i, rst_ni)
  `BGW_ASSERT(a_ready_pending, start_ready_o == !pend_q, clk_i, rst_ni)
  `BGW_ASSERT(a_pending_running, pend_q |-> run_q, clk_i, rst_ni)
  `BGW_ASSERT(a_busy_after_start, start_fire |=> busy_o, clk_i, rst_ni)

  // Program stays put while a session runs
  `BGW_ASSUME(m_prog_stable, run_q && $past(run_q) |-> $stable(prog_i) && $stable(last_elem_i)
                             && $stable(bg_mask_i), clk_i, rst_ni)

  // One operation per cycle inside a session
  `BGW_ASSERT(a_no_bubble, req_o.valid && !req_o.eos && !abort_i |=> req_o.valid, clk_i, rst_ni)
  `BGW_ASSERT(a_session_held, req_o.active && !req_o.eos |=> req_o.active && $stable(req_o.group),
              clk_i, rst_ni)
  `BGW_ASSERT(
      a_idle_start_latency,
      start_fire && !run_q && !abort_i |=> req_o.active && (req_o.valid || req_o.eos) && req_o.group == $past
      (start_group_i), clk_i, rst_ni)

  // Request fields
  `BGW_ASSERT(a_valid_active, req_o.valid |-> req_o.active, clk_i, rst_ni)
  `BGW_ASSERT(a_eos_active, req_o.eos |-> req_o.active, clk_i, rst_ni)
  `BGW_ASSERT(
      a_abort_marker,
      req_o.abort |-> req_o.eos && !req_o.valid && !req_o.write && req_o.addr == '0 && req_o.bg == BgSolid && !req_o.inverse,
      clk_i, rst_ni)
  `BGW_ASSERT(a_abort_next, abort_take |=> req_o.abort, clk_i, rst_ni)
  `BGW_ASSERT(
      a_idle_zero,
      !req_o.active |-> !req_o.valid && !req_o.eos && !req_o.abort && !req_o.write && req_o.addr == '0 && !req_o.inverse,
      clk_i, rst_ni)
  `BGW_ASSERT(a_addr_range, req_o.valid && !is_tag_group(req_o.group) |-> req_o.addr <= DataMask,
              clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_req_known, req_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_busy_known, busy_o, clk_i, rst_ni)

  `BGW_COVER(c_back_to_back, req_o.eos && !req_o.abort ##1 req_o.valid, clk_i, rst_ni)
  `BGW_COVER(c_abort_running, req_o.valid ##1 req_o.abort, clk_i, rst_ni)

endmodule

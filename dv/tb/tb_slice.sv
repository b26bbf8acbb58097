// =============================================================================
// tb_slice.sv
// Slice harness: controller, collars, macros and fuse array
// =============================================================================

module tb_slice
  import bgw_pkg::*;
#(
  parameter int unsigned Depth      = 1,
  parameter int unsigned ReadLatMax = 2,

  // Groups whose macros sit behind a collar. A group left out has its macro
  // models and repair chain but no collar, so it returns no report or marker
  // and must not be tested.
  parameter logic [NumGroups-1:0] CollarGroups = '1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          tck_i,
  input  logic                          trst_ni,
  input  logic                          tms_i,
  input  logic                          tdi_i,
  output logic                          tdo_o,
  output logic                          tdo_en_o,
  input  logic                          boot_en_i,
  output logic                          bisr_done_o,
  output logic                          bisr_pass_o,
  output logic                          irq_o,

  // APB, named for the cocotb bus driver
  input  logic                          apb_psel,
  input  logic                          apb_penable,
  input  logic                          apb_pwrite,
  input  logic [RegAddrW-1:0]           apb_paddr,
  input  logic [RegDataW-1:0]           apb_pwdata,
  input  logic [RegDataW/8-1:0]         apb_pstrb,
  input  logic [2:0]                    apb_pprot,
  output logic [RegDataW-1:0]           apb_prdata,
  output logic                          apb_pready,
  output logic                          apb_pslverr,

  // Fuse array backdoor
  input  logic                          fuse_bd_we_i,
  input  logic [FuseAddrW-1:0]          fuse_bd_addr_i,
  input  logic [FuseWordW-1:0]          fuse_bd_data_i,
  input  logic                          fuse_bd_refuse_we_i,
  input  logic [FuseWordW-1:0]          fuse_bd_refuse_i,
  output logic [FuseWordW-1:0]          fuse_bd_rdata_o,

  // Macro fault tables
  input  logic                          fault_we_i,
  input  logic [MacroW-1:0]             fault_macro_i,
  input  logic [5:0]                    fault_index_i,
  input  logic [3:0]                    fault_kind_i,
  input  logic [9:0]                    fault_row_i,
  input  logic [9:0]                    fault_col_i,
  input  logic [9:0]                    fault_arow_i,
  input  logic [9:0]                    fault_acol_i,
  input  logic [3:0]                    fault_param_i,
  input  logic                          mem_clear_i,
  input  logic [NumGroups-1:0]          chain_flip_i,

  // Probes
  output logic [31:0]                   cycle_o,
  output logic [1:0]                    cfg_depth_o,
  output logic [1:0]                    cfg_read_lat_max_o,
  output logic [$bits(bgw_test_req_t)-1:0] test_req_o,
  output logic [NumSlots*$bits(bgw_fail_t)-1:0] fail_o,
  output logic [NumMacros-1:0]          func_hold_o,
  output logic                          rep_sdi_o,
  output logic [NumGroups-1:0]          rep_shift_o,
  output logic [NumGroups-1:0]          rep_update_o,
  output logic [NumGroups-1:0]          rep_sdo_o,
  input  logic [MacroW-1:0]             probe_macro_i,
  output logic [RepRegW-1:0]            probe_rep_reg_o,
  output logic [RepRegW-1:0]            probe_rep_active_o,
  output logic                          fuse_rd_req_o,
  output logic [FuseAddrW-1:0]          fuse_rd_addr_o,
  output logic                          fuse_rd_ack_o,
  output logic                          fuse_pg_req_o,
  output logic [FuseAddrW-1:0]          fuse_pg_addr_o,
  output logic [FuseWordW-1:0]          fuse_pg_data_o,
  output logic                          fuse_pg_ack_o,

  // Functional traffic
  output logic                          func_traffic_o,
  output logic [31:0]                   func_reads_checked_o,
  output logic [31:0]                   func_writes_o,
  output logic [31:0]                   func_dropped_o,
  output logic [31:0]                   func_hold_cycles_o,
  output logic [31:0]                   func_errors_o,

  // Outputs that changed between clk_i edges
  output logic [31:0]                   edge_errors_o
);

  assign cfg_depth_o        = 2'(Depth);
  assign cfg_read_lat_max_o = 2'(ReadLatMax);

  // ---------------------------------------------------------------------------
  // Controller
  // ---------------------------------------------------------------------------
  bgw_test_req_t              test_req;
  bgw_fail_t [NumSlots-1:0]   fail_merged;
  logic                       rep_sdi;
  logic [NumGroups-1:0]       rep_shift;
  logic [NumGroups-1:0]       rep_update;
  logic [NumGroups-1:0]       rep_sdo;
  logic                       fuse_rd_req;
  logic [FuseAddrW-1:0]       fuse_rd_addr;
  logic                       fuse_rd_ack;
  logic [FuseWordW-1:0]       fuse_rd_data;
  logic                       fuse_pg_req;
  logic [FuseAddrW-1:0]       fuse_pg_addr;
  logic [FuseWordW-1:0]       fuse_pg_data;
  logic                       fuse_pg_ack;

  bgw_top u_top (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .psel_i         (apb_psel),
    .penable_i      (apb_penable),
    .pwrite_i       (apb_pwrite),
    .paddr_i        (apb_paddr),
    .pwdata_i       (apb_pwdata),
    .pstrb_i        (apb_pstrb),
    .pprot_i        (apb_pprot),
    .prdata_o       (apb_prdata),
    .pready_o       (apb_pready),
    .pslverr_o      (apb_pslverr),
    .irq_o          (irq_o),
    .tck_i          (tck_i),
    .trst_ni        (trst_ni),
    .tms_i          (tms_i),
    .tdi_i          (tdi_i),
    .tdo_o          (tdo_o),
    .tdo_en_o       (tdo_en_o),
    .boot_en_i      (boot_en_i),
    .bisr_done_o    (bisr_done_o),
    .bisr_pass_o    (bisr_pass_o),
    .test_req_o     (test_req),
    .fail_i         (fail_merged),
    .rep_sdi_o      (rep_sdi),
    .rep_shift_o    (rep_shift),
    .rep_update_o   (rep_update),
    .rep_sdo_i      (rep_sdo),
    .fuse_rd_req_o  (fuse_rd_req),
    .fuse_rd_addr_o (fuse_rd_addr),
    .fuse_rd_ack_i  (fuse_rd_ack),
    .fuse_rd_data_i (fuse_rd_data),
    .fuse_pg_req_o  (fuse_pg_req),
    .fuse_pg_addr_o (fuse_pg_addr),
    .fuse_pg_data_o (fuse_pg_data),
    .fuse_pg_ack_i  (fuse_pg_ack)
  );

  // ---------------------------------------------------------------------------
  // Fuse array
  // ---------------------------------------------------------------------------
  bgw_fuse_model u_fuse (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rd_req_i       (fuse_rd_req),
    .rd_addr_i      (fuse_rd_addr),
    .rd_ack_o       (fuse_rd_ack),
    .rd_data_o      (fuse_rd_data),
    .pg_req_i       (fuse_pg_req),
    .pg_addr_i      (fuse_pg_addr),
    .pg_data_i      (fuse_pg_data),
    .pg_ack_o       (fuse_pg_ack),
    .bd_we_i        (fuse_bd_we_i),
    .bd_addr_i      (fuse_bd_addr_i),
    .bd_data_i      (fuse_bd_data_i),
    .bd_refuse_we_i (fuse_bd_refuse_we_i),
    .bd_refuse_i    (fuse_bd_refuse_i),
    .bd_rdata_o     (fuse_bd_rdata_o)
  );

  // ---------------------------------------------------------------------------
  // Collar reset, taken at clk_i edges like the controller's
  // ---------------------------------------------------------------------------
  // The two flops match bgw_rst_sync_edge, written out here because a
  // synthesized controller may carry that module under the same name.
  logic [1:0] collar_rst_q;

  always_ff @(posedge clk_i) begin
    collar_rst_q <= {collar_rst_q[0], rst_ni};
  end

  // Power-on: both resets take effect only at clk_i edges, so from the random
  // start state they are held in effect until the clock has run three edges
  // with rst_ni low. The coverage models start from zero, which is already in
  // reset, and a netlist starts from X, which its own reset clears at the
  // second edge.
`ifndef VERILATOR
  initial begin
    force collar_rst_q = '0;
`ifndef BGW_GATE_NETLIST
    force u_top.rst_core_n = 1'b0;
`endif
    repeat (3) @(posedge clk_i);
    #0.1 release collar_rst_q;
`ifndef BGW_GATE_NETLIST
    release u_top.rst_core_n;
`endif
  end
`endif

  // ---------------------------------------------------------------------------
  // Functional traffic, on with +func_traffic=1 and seeded by +func_seed
  // ---------------------------------------------------------------------------
  localparam int unsigned Latency = 2 * Depth + ReadLatMax + 3;

  logic        traffic_en;
  logic [63:0] traffic_seed;
  logic [31:0] macro_reads   [NumMacros];
  logic [31:0] macro_writes  [NumMacros];
  logic [31:0] macro_dropped [NumMacros];
  logic [31:0] macro_holds   [NumMacros];
  logic [31:0] macro_errors  [NumMacros];
  logic [31:0] collar_edge_errors [NumMacros];
  logic [31:0] top_edge_errors;

  initial begin
    int unsigned on;
    longint unsigned seed;
    if (!$value$plusargs("func_traffic=%d", on)) on = 0;
    if (!$value$plusargs("func_seed=%d", seed)) seed = 1;
    traffic_en   = on != 0;
    traffic_seed = 64'(seed) + 64'h1;
  end

  // Summed once a cycle, because a sum over every change would run 136 times
  always @(negedge clk_i) begin
    func_reads_checked_o = '0;
    func_writes_o        = '0;
    func_dropped_o       = '0;
    func_hold_cycles_o   = '0;
    func_errors_o        = '0;
    edge_errors_o        = top_edge_errors;
    for (int m = 0; m < NumMacros; m++) begin
      func_reads_checked_o += macro_reads[m];
      func_writes_o        += macro_writes[m];
      func_dropped_o       += macro_dropped[m];
      func_hold_cycles_o   += macro_holds[m];
      func_errors_o        += macro_errors[m];
      edge_errors_o        += collar_edge_errors[m];
    end
  end

  assign func_traffic_o = traffic_en;

  // ---------------------------------------------------------------------------
  // Groups of collars and macros
  // ---------------------------------------------------------------------------
  bgw_fail_t                  group_fail   [NumGroups][NumSlots];
  logic [RepRegW-1:0]         macro_reg    [NumMacros];
  logic [RepRegW-1:0]         macro_active [NumMacros];

  for (genvar g = 0; g < NumGroups; g++) begin : gen_group
    localparam bit          IsTag    = (g == TagGroup);
    localparam int unsigned Words    = IsTag ? TagWords : DataWords;
    localparam int unsigned Bits     = IsTag ? TagBits : DataBits;
    localparam int unsigned ReadLat  = IsTag ? 2 : 1;
    localparam int unsigned MemAddrW = $clog2(Words);

    // Serial chain, slot 7 first
    logic [NumSlots:0] chain;

    assign chain[NumSlots] = rep_sdi;
    assign rep_sdo[g]      = chain[0] ^ chain_flip_i[g];

    for (genvar s = 0; s < NumSlots; s++) begin : gen_slot
      localparam int unsigned Macro = NumSlots * g + s;

      logic                mem_ce;
      logic                mem_we;
      logic [MemAddrW-1:0] mem_addr;
      logic [Bits-1:0]     mem_wdata;
      logic [Bits-1:0]     mem_rdata;
      logic                func_ce;
      logic                func_we;
      logic [MemAddrW-1:0] func_addr;
      logic [Bits-1:0]     func_wdata;
      logic [Bits-1:0]     func_rdata;
      logic                fault_we;
      logic                scrub;
      bgw_fail_t           fail;

      assign fault_we = fault_we_i && fault_macro_i == MacroW'(Macro);

      bgw_func_traffic #(
        .Macro   (Macro),
        .Group   (g),
        .Words   (Words),
        .Bits    (Bits),
        .ReadLat (ReadLat),
        .Latency (Latency)
      ) u_traffic (
        .clk_i           (clk_i),
        .rst_ni          (collar_rst_q[1]),
        .enable_i        (traffic_en),
        .seed_i          (traffic_seed),
        .test_req_i      (test_req),
        .func_hold_i     (func_hold_o[Macro]),
        .clear_i         (mem_clear_i),
        .fault_we_i      (fault_we),
        .fault_kind_i    (fault_kind_i),
        .rep_active_i    (macro_active[Macro]),
        .scrub_o         (scrub),
        .func_ce_o       (func_ce),
        .func_we_o       (func_we),
        .func_addr_o     (func_addr),
        .func_wdata_o    (func_wdata),
        .func_rdata_i    (func_rdata),
        .reads_checked_o (macro_reads[Macro]),
        .writes_done_o   (macro_writes[Macro]),
        .dropped_o       (macro_dropped[Macro]),
        .hold_cycles_o   (macro_holds[Macro]),
        .errors_o        (macro_errors[Macro])
      );

      if (CollarGroups[g]) begin : g_collar
        bgw_collar #(
          .Group      (g),
          .Words      (Words),
          .Bits       (Bits),
          .Depth      (Depth),
          .ReadLat    (ReadLat),
          .ReadLatMax (ReadLatMax)
        ) u_collar (
          .clk_i        (clk_i),
          .rst_ni       (collar_rst_q[1]),
          .test_req_i   (test_req),
          .fail_o       (fail),
          .func_ce_i    (func_ce),
          .func_we_i    (func_we),
          .func_addr_i  (func_addr),
          .func_wdata_i (func_wdata),
          .func_rdata_o (func_rdata),
          .func_hold_o  (func_hold_o[Macro]),
          .mem_ce_o     (mem_ce),
          .mem_we_o     (mem_we),
          .mem_addr_o   (mem_addr),
          .mem_wdata_o  (mem_wdata),
          .mem_rdata_i  (mem_rdata)
        );

        bgw_edge_monitor #(
          .Width (3 + MemAddrW + Bits),
          .Name  ("collar outputs")
        ) u_edge_monitor (
          .clk_i     (clk_i),
          .signals_i ({func_hold_o[Macro], mem_ce, mem_we, mem_addr, mem_wdata}),
          .errors_o  (collar_edge_errors[Macro])
        );
      end else begin : g_no_collar
        assign fail               = '0;
        assign func_hold_o[Macro] = 1'b0;
        assign func_rdata         = '0;
        assign mem_ce             = 1'b0;
        assign mem_we             = 1'b0;
        assign mem_addr           = '0;
        assign mem_wdata          = '0;
        assign collar_edge_errors[Macro] = '0;
      end

      bgw_sram_model #(
        .Words   (Words),
        .Bits    (Bits),
        .ReadLat (ReadLat)
      ) u_macro (
        .clk_i         (clk_i),
        .ce_i          (mem_ce),
        .we_i          (mem_we),
        .addr_i        (mem_addr),
        .wdata_i       (mem_wdata),
        .rdata_o       (mem_rdata),
        .rep_sin_i     (chain[s+1]),
        .rep_shift_i   (rep_shift[g]),
        .rep_update_i  (rep_update[g]),
        .rep_sout_o    (chain[s]),
        .rep_reg_o     (macro_reg[Macro]),
        .rep_active_o  (macro_active[Macro]),
        .clear_i       (mem_clear_i),
        .scrub_i       (scrub),
        .fault_we_i    (fault_we),
        .fault_index_i (fault_index_i),
        .fault_kind_i  (fault_kind_i),
        .fault_row_i   (fault_row_i),
        .fault_col_i   (fault_col_i),
        .fault_arow_i  (fault_arow_i),
        .fault_acol_i  (fault_acol_i),
        .fault_param_i (fault_param_i)
      );

      assign group_fail[g][s] = fail;
    end
  end

  // ---------------------------------------------------------------------------
  // Controller outputs that face logic outside the core reset
  // ---------------------------------------------------------------------------
  bgw_edge_monitor #(
    .Width ($bits(bgw_test_req_t) + 1 + 2 * NumGroups + 2 + 2 * FuseAddrW + FuseWordW),
    .Name  ("controller outputs")
  ) u_edge_monitor (
    .clk_i     (clk_i),
    .signals_i ({test_req, rep_sdi, rep_shift, rep_update, fuse_rd_req, fuse_rd_addr,
                 fuse_pg_req, fuse_pg_addr, fuse_pg_data}),
    .errors_o  (top_edge_errors)
  );

  // ---------------------------------------------------------------------------
  // Per-slot merge of the seventeen reports
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      fail_merged[s] = '0;
      for (int g = 0; g < NumGroups; g++) fail_merged[s] |= group_fail[g][s];
    end
  end

  // ---------------------------------------------------------------------------
  // Probes
  // ---------------------------------------------------------------------------
  assign test_req_o     = test_req;
  assign fail_o         = fail_merged;
  assign rep_sdi_o      = rep_sdi;
  assign rep_shift_o    = rep_shift;
  assign rep_update_o   = rep_update;
  assign rep_sdo_o      = rep_sdo;
  assign fuse_rd_req_o  = fuse_rd_req;
  assign fuse_rd_addr_o = fuse_rd_addr;
  assign fuse_rd_ack_o  = fuse_rd_ack;
  assign fuse_pg_req_o  = fuse_pg_req;
  assign fuse_pg_addr_o = fuse_pg_addr;
  assign fuse_pg_data_o = fuse_pg_data;
  assign fuse_pg_ack_o  = fuse_pg_ack;

  // ---------------------------------------------------------------------------
  // Monitor log of requests and reports
  // ---------------------------------------------------------------------------
  // Sampled at the rising edge, so each line holds the value of the cycle
  // that the edge closes, tagged with that cycle's number as seen on cycle_o.
  bit [31:0]            cycle_q;
  int                   log_fd;
  logic [NumMacros-1:0] hold_q;

  initial log_fd = $fopen("slice_monitor.log", "w");

  always @(posedge clk_i) begin
    bit written;
    written = 1'b0;
    if ($isunknown(test_req) || $isunknown(fail_merged)) begin
      $fwrite(log_fd, "X %0d\n", cycle_q);
      written = 1'b1;
    end else begin
      if (test_req != '0) begin
        $fwrite(log_fd, "R %0d %h\n", cycle_q, test_req);
        written = 1'b1;
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (fail_merged[s] != '0) begin
          $fwrite(log_fd, "F %0d %0d %h\n", cycle_q, s, fail_merged[s]);
          written = 1'b1;
        end
      end
    end
    if (func_hold_o !== hold_q) begin
      $fwrite(log_fd, "H %0d %h\n", cycle_q, func_hold_o);
      written = 1'b1;
    end
    if (written) $fflush(log_fd);
    hold_q  <= func_hold_o;
    cycle_q <= cycle_q + 1;
  end

  assign cycle_o = cycle_q;

  assign probe_rep_reg_o    = (probe_macro_i < NumMacros) ? macro_reg[probe_macro_i] : '0;
  assign probe_rep_active_o = (probe_macro_i < NumMacros) ? macro_active[probe_macro_i] : '0;

endmodule

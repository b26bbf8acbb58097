// =============================================================================
// tb_collar_unit.sv
// Collar with flat ports for unit tests
// =============================================================================

module tb_collar_unit
  import bgw_pkg::*;
#(
    parameter  int unsigned Group      = 3,
    parameter  int unsigned Words      = DataWords,
    parameter  int unsigned Bits       = DataBits,
    parameter  int unsigned Depth      = 1,
    parameter  int unsigned ReadLat    = 1,
    parameter  int unsigned ReadLatMax = 1,
    localparam int unsigned MemAddrW   = $clog2(Words),
    localparam int unsigned ReqW       = $bits(bgw_test_req_t),
    localparam int unsigned FailW      = $bits(bgw_fail_t)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [    ReqW-1:0] test_req_i,
    output logic [   FailW-1:0] fail_o,
    input  logic                func_ce_i,
    input  logic                func_we_i,
    input  logic [MemAddrW-1:0] func_addr_i,
    input  logic [    Bits-1:0] func_wdata_i,
    output logic [    Bits-1:0] func_rdata_o,
    output logic                func_hold_o,
    output logic                mem_ce_o,
    output logic                mem_we_o,
    output logic [MemAddrW-1:0] mem_addr_o,
    output logic [    Bits-1:0] mem_wdata_o,
    input  logic [    Bits-1:0] mem_rdata_i,

    // Configuration seen by the test
    output logic [7:0] cfg_group_o,
    output logic [1:0] cfg_depth_o,
    output logic [3:0] cfg_read_lat_o,
    output logic [3:0] cfg_read_lat_max_o
);

  bgw_fail_t fail;

  assign fail_o             = fail;
  assign cfg_group_o        = 8'(Group);
  assign cfg_depth_o        = 2'(Depth);
  assign cfg_read_lat_o     = 4'(ReadLat);
  assign cfg_read_lat_max_o = 4'(ReadLatMax);

  // A synthesized netlist has its parameters built in, so the harness's
  // parameters must match those of its synthesis
  bgw_collar
`ifndef BGW_GATE
  #(
      .Group     (Group),
      .Words     (Words),
      .Bits      (Bits),
      .Depth     (Depth),
      .ReadLat   (ReadLat),
      .ReadLatMax(ReadLatMax)
  )
`endif
  u_collar (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_req_i  (test_req_i),
      .fail_o      (fail),
      .func_ce_i   (func_ce_i),
      .func_we_i   (func_we_i),
      .func_addr_i (func_addr_i),
      .func_wdata_i(func_wdata_i),
      .func_rdata_o(func_rdata_o),
      .func_hold_o (func_hold_o),
      .mem_ce_o    (mem_ce_o),
      .mem_we_o    (mem_we_o),
      .mem_addr_o  (mem_addr_o),
      .mem_wdata_o (mem_wdata_o),
      .mem_rdata_i (mem_rdata_i)
  );

endmodule

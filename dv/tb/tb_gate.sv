// =============================================================================
// tb_gate.sv
// Script-driven slice harness for long gate-level runs
// =============================================================================

module tb_gate
  import bgw_pkg::*;
#(
  parameter int unsigned Depth = 3
);

  // ---------------------------------------------------------------------------
  // Clocks and harness ports
  // ---------------------------------------------------------------------------
  localparam realtime ClkHalf = 0.833ns;
  localparam realtime TckHalf = 10ns;

  logic                   clk = 1'b0;
  logic                   tck = 1'b0;
  logic                   rst_n;
  logic                   trst_n;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [RegAddrW-1:0]    paddr;
  logic [RegDataW-1:0]    pwdata;
  logic [RegDataW-1:0]    prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;
  logic                   tdo;
  logic                   tdo_en;
  logic                   bisr_done;
  logic                   bisr_pass;
  logic                   fuse_bd_we;
  logic [FuseAddrW-1:0]   fuse_bd_addr;
  logic [FuseWordW-1:0]   fuse_bd_data;
  logic                   fuse_bd_refuse_we;
  logic [FuseWordW-1:0]   fuse_bd_refuse;
  logic                   fault_we;
  logic [MacroW-1:0]      fault_macro;
  logic [2:0]             fault_index;
  logic [3:0]             fault_kind;
  logic [9:0]             fault_row;
  logic [9:0]             fault_col;
  logic [9:0]             fault_arow;
  logic [9:0]             fault_acol;
  logic [3:0]             fault_param;
  logic                   mem_clear;
  logic [31:0]            cycle;
  logic [MacroW-1:0]      probe_macro;
  logic [RepRegW-1:0]     probe_reg;
  logic [RepRegW-1:0]     probe_active;
  logic [$bits(bgw_test_req_t)-1:0] test_req;
  logic                   rep_sdi;
  logic [NumGroups-1:0]   rep_shift;
  logic [NumGroups-1:0]   rep_update;
  logic                   fuse_rd_req;
  logic                   fuse_pg_req;

  always #(ClkHalf) clk = ~clk;
  always #(TckHalf) tck = ~tck;

  tb_slice #(
    .Depth (Depth)
  ) u_slice (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .tck_i               (tck),
    .trst_ni             (trst_n),
    .tms_i               (1'b0),
    .tdi_i               (1'b0),
    .tdo_o               (tdo),
    .tdo_en_o            (tdo_en),
    .boot_en_i           (1'b0),
    .bisr_done_o         (bisr_done),
    .bisr_pass_o         (bisr_pass),
    .irq_o               (irq),
    .apb_psel            (psel),
    .apb_penable         (penable),
    .apb_pwrite          (pwrite),
    .apb_paddr           (paddr),
    .apb_pwdata          (pwdata),
    .apb_pstrb           (4'hF),
    .apb_pprot           (3'b000),
    .apb_prdata          (prdata),
    .apb_pready          (pready),
    .apb_pslverr         (pslverr),
    .fuse_bd_we_i        (fuse_bd_we),
    .fuse_bd_addr_i      (fuse_bd_addr),
    .fuse_bd_data_i      (fuse_bd_data),
    .fuse_bd_refuse_we_i (fuse_bd_refuse_we),
    .fuse_bd_refuse_i    (fuse_bd_refuse),
    .fuse_bd_rdata_o     (),
    .fault_we_i          (fault_we),
    .fault_macro_i       (fault_macro),
    .fault_index_i       (fault_index),
    .fault_kind_i        (fault_kind),
    .fault_row_i         (fault_row),
    .fault_col_i         (fault_col),
    .fault_arow_i        (fault_arow),
    .fault_acol_i        (fault_acol),
    .fault_param_i       (fault_param),
    .mem_clear_i         (mem_clear),
    .chain_flip_i        ('0),
    .cycle_o             (cycle),
    .cfg_depth_o         (),
    .cfg_read_lat_max_o  (),
    .test_req_o          (test_req),
    .fail_o              (),
    .func_hold_o         (),
    .rep_sdi_o           (rep_sdi),
    .rep_shift_o         (rep_shift),
    .rep_update_o        (rep_update),
    .rep_sdo_o           (),
    .probe_macro_i       (probe_macro),
    .probe_rep_reg_o     (probe_reg),
    .probe_rep_active_o  (probe_active),
    .fuse_rd_req_o       (fuse_rd_req),
    .fuse_rd_addr_o      (),
    .fuse_rd_ack_o       (),
    .fuse_pg_req_o       (fuse_pg_req),
    .fuse_pg_addr_o      (),
    .fuse_pg_data_o      (),
    .fuse_pg_ack_o       (),
    .edge_errors_o       ()
  );

  // ---------------------------------------------------------------------------
  // Unknown control outputs, every cycle out of reset
  // ---------------------------------------------------------------------------
  int log_fd;
  bit watch_controls = 1'b0;

  always @(negedge clk) begin
    if (watch_controls && $isunknown({test_req, irq, pready, pslverr, bisr_done, rep_shift,
                                      rep_update, fuse_rd_req, fuse_pg_req, tdo_en})) begin
      $fwrite(log_fd, "X %0d %b %b %b %b %b %b %b %b %b %b\n", cycle, test_req, irq, pready,
              pslverr, bisr_done, rep_shift, rep_update, fuse_rd_req, fuse_pg_req, tdo_en);
    end
  end

  // ---------------------------------------------------------------------------
  // Harness steps
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    psel              = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    fuse_bd_we        = 1'b0;
    fuse_bd_addr      = '0;
    fuse_bd_data      = '0;
    fuse_bd_refuse_we = 1'b0;
    fuse_bd_refuse    = '0;
    fault_we          = 1'b0;
    fault_macro       = '0;
    fault_index       = '0;
    fault_kind        = '0;
    fault_row         = '0;
    fault_col         = '0;
    fault_arow        = '0;
    fault_acol        = '0;
    fault_param       = '0;
    mem_clear         = 1'b0;
    probe_macro       = '0;
  endtask

  // Both resets for a number of cycles, released just after a rising edge
  task automatic reset(input int cycles);
    @(negedge clk);
    rst_n  = 1'b0;
    trst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #100ps;
    rst_n  = 1'b1;
    trst_n = 1'b1;
    watch_controls = 1'b1;
    @(posedge clk);
  endtask

  // One APB transfer; pready is looked at a quarter cycle after the falling edge
  task automatic apb(input bit write, input logic [RegAddrW-1:0] addr,
                     input logic [RegDataW-1:0] data, output logic [RegDataW-1:0] rdata,
                     output logic err, output int done_cycle);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      #(ClkHalf / 2);
      if (pready !== 1'b0) break;
      @(negedge clk);
    end
    rdata      = prdata;
    err        = pslverr;
    done_cycle = cycle;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic pulse_fuse(input bit refuse, input int addr, input logic [31:0] data);
    @(negedge clk);
    fuse_bd_addr = FuseAddrW'(addr);
    if (refuse) begin
      fuse_bd_refuse_we = 1'b1;
      fuse_bd_refuse    = data;
    end else begin
      fuse_bd_we   = 1'b1;
      fuse_bd_data = data;
    end
    @(negedge clk);
    fuse_bd_we        = 1'b0;
    fuse_bd_refuse_we = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------
  // One command a line: clear, fuse A D, refuse A M, reset N, cycles N,
  // write A D, read A, idle STATUS_OFFSET BUSY_MASK TIMEOUT POLL,
  // inject M I KIND ROW COL AROW ACOL PARAM, probe M, mark NAME. Numbers are
  // hexadecimal. Every result goes to the log with the cycle it was seen in.
  initial begin
    string script_name;
    string log_name;
    string command;
    string name;
    int    script_fd;
    int    count;
    logic [31:0] args [8];
    logic [31:0] rdata;
    logic        err;
    int          done_cycle;

    if (!$value$plusargs("script=%s", script_name)) script_name = "gate.script";
    if (!$value$plusargs("log=%s", log_name)) log_name = "gate.log";
    script_fd = $fopen(script_name, "r");
    log_fd    = $fopen(log_name, "w");
    if (script_fd == 0) $fatal(1, "no script %s", script_name);

    // Inputs idle and resets low from time 0, every register unknown
    idle_inputs();
    rst_n  = 1'b0;
    trst_n = 1'b0;

    while (!$feof(script_fd)) begin
      count = $fscanf(script_fd, "%s", command);
      if (count != 1) break;
      case (command)
        "clear": begin
          @(negedge clk);
          mem_clear = 1'b1;
          @(negedge clk);
          mem_clear = 1'b0;
        end
        "fuse", "refuse": begin
          void'($fscanf(script_fd, "%h %h", args[0], args[1]));
          pulse_fuse(command == "refuse", args[0], args[1]);
        end
        "reset": begin
          void'($fscanf(script_fd, "%h", args[0]));
          reset(args[0]);
          $fwrite(log_fd, "reset %0d\n", cycle);
        end
        "cycles": begin
          void'($fscanf(script_fd, "%h", args[0]));
          repeat (args[0]) @(posedge clk);
        end
        "write": begin
          void'($fscanf(script_fd, "%h %h", args[0], args[1]));
          apb(1'b1, RegAddrW'(args[0]), args[1], rdata, err, done_cycle);
          $fwrite(log_fd, "write %0d %h %h %b\n", done_cycle, args[0], args[1], err);
        end
        "read": begin
          void'($fscanf(script_fd, "%h", args[0]));
          apb(1'b0, RegAddrW'(args[0]), '0, rdata, err, done_cycle);
          $fwrite(log_fd, "read %0d %h %h %b\n", done_cycle, args[0], rdata, err);
        end
        "idle": begin
          void'($fscanf(script_fd, "%h %h %h %h", args[0], args[1], args[2], args[3]));
          count = 0;
          forever begin
            apb(1'b0, RegAddrW'(args[0]), '0, rdata, err, done_cycle);
            if (err !== 1'b0 || $isunknown(rdata) || (rdata & args[1]) == 0) break;
            if (count >= args[2]) break;
            repeat (args[3]) @(posedge clk);
            count += args[3];
          end
          $fwrite(log_fd, "idle %0d %h %b %0d\n", done_cycle, rdata, err, count);
        end
        "inject": begin
          for (int k = 0; k < 8; k++) void'($fscanf(script_fd, "%h", args[k]));
          @(negedge clk);
          fault_we    = 1'b1;
          fault_macro = MacroW'(args[0]);
          fault_index = 3'(args[1]);
          fault_kind  = 4'(args[2]);
          fault_row   = 10'(args[3]);
          fault_col   = 10'(args[4]);
          fault_arow  = 10'(args[5]);
          fault_acol  = 10'(args[6]);
          fault_param = 4'(args[7]);
          @(negedge clk);
          fault_we = 1'b0;
        end
        "probe": begin
          void'($fscanf(script_fd, "%h", args[0]));
          probe_macro = MacroW'(args[0]);
          #1ps;
          $fwrite(log_fd, "probe %0d %h %h %h\n", cycle, args[0], probe_reg, probe_active);
        end
        "mark": begin
          void'($fscanf(script_fd, "%s", name));
          $fwrite(log_fd, "mark %0d %s\n", cycle, name);
        end
        default: $fatal(1, "unknown script command %s", command);
      endcase
    end

    $fwrite(log_fd, "fuse_protocol_errors %0d\n", u_slice.u_fuse.protocol_errors);
    $fwrite(log_fd, "end %0d\n", cycle);
    $fclose(log_fd);
    $finish;
  end

endmodule

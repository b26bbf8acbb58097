`verilator_config
// Lint waivers, each with its reason

// Packages hold constants for several units and the testbench, and a lint of
// one unit compiles every package of the file list
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// Helper functions take whole row and mux fields and use only their low bits
lint_off -rule UNUSEDSIGNAL -file "*/bgw_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/bgw_lb_pkg.sv"

// Field names such as abort are not C++ identifiers in this flow
lint_off -rule SYMRSVDWORD

// The assertion macros read each domain's reset in their disable condition
lint_off -rule SYNCASYNCNET

// The error logger's counter width is a parameter of the top and the ingress
// under the package constant's name, which gives its default
lint_off -rule VARHIDDEN -file "*/bgw_errlog_top.sv" -match "*'CounterW'*"
lint_off -rule VARHIDDEN -file "*/bgw_el_ingress.sv" -match "*'CounterW'*"

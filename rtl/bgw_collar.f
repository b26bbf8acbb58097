bgw_pkg.sv
bgw_collar.sv

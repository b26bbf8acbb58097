[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 30
timeout 300

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS bgw_el_pkg.sv bgw_sync.sv bgw_warm_sync.sv bgw_el_ingress.sv errlog_ingress_check.sv --top errlog_ingress_check
prep -top errlog_ingress_check

[files]
rtl/bgw_assert.svh
rtl/bgw_el_pkg.sv
rtl/bgw_sync.sv
rtl/bgw_warm_sync.sv
rtl/bgw_el_ingress.sv
formal/errlog_ingress_check.sv

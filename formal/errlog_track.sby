[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30
timeout 300

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS bgw_el_pkg.sv bgw_sync.sv bgw_warm_sync.sv bgw_el_track_match.sv bgw_el_track.sv errlog_track_check.sv --top errlog_track_check
prep -top errlog_track_check

[files]
rtl/bgw_assert.svh
rtl/bgw_el_pkg.sv
rtl/bgw_sync.sv
rtl/bgw_warm_sync.sv
rtl/bgw_el_track_match.sv
rtl/bgw_el_track.sv
formal/errlog_track_check.sv

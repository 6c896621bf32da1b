[tasks]
prove
short
cover

[options]
prove: mode prove
prove: depth 4
short: mode prove
short: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
short: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang --top bdn_fetch_tracker_formal -G TRACKER_COUNT=8 -G TIMEOUT=8 -G INVARIANTS=1 bdn_pkg.sv bdn_fetch_pkg.sv bdn_skid.sv bdn_fifo.sv bdn_fetch_tracker.sv bdn_fetch_tracker_formal.sv
short: read_slang --top bdn_fetch_tracker_formal -G TRACKER_COUNT=2 -G TIMEOUT=1 -G INVARIANTS=1 bdn_pkg.sv bdn_fetch_pkg.sv bdn_skid.sv bdn_fifo.sv bdn_fetch_tracker.sv bdn_fetch_tracker_formal.sv
cover: read_slang --top bdn_fetch_tracker_formal -G TRACKER_COUNT=2 -G TIMEOUT=1 bdn_pkg.sv bdn_fetch_pkg.sv bdn_skid.sv bdn_fifo.sv bdn_fetch_tracker.sv bdn_fetch_tracker_formal.sv
prep -top bdn_fetch_tracker_formal

[files]
rtl/bdn_pkg.sv
rtl/units/bdn_fetch_pkg.sv
rtl/lib/bdn_skid.sv
rtl/lib/bdn_fifo.sv
rtl/units/bdn_fetch_tracker.sv
dv/formal/fetch_tracker/bdn_fetch_tracker_formal.sv

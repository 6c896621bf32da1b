[tasks]
bmc
prove
pdr
cover

[options]
bmc: mode bmc
bmc: depth 30
prove: mode prove
prove: depth 4
pdr: mode prove
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc yices
prove: smtbmc yices
pdr: abc pdr
cover: smtbmc yices

[script]
bmc: read_slang --top bdn_fetch_tracker_formal -G TRACKER_COUNT=3 -G TIMEOUT=1 bdn_pkg.sv bdn_fetch_pkg.sv bdn_skid.sv bdn_fifo.sv bdn_fetch_tracker.sv bdn_fetch_tracker_formal.sv
prove: read_slang --top bdn_fetch_tracker_formal -G TRACKER_COUNT=2 -G TIMEOUT=1 -G INVARIANTS=1 bdn_pkg.sv bdn_fetch_pkg.sv bdn_skid.sv bdn_fifo.sv bdn_fetch_tracker.sv bdn_fetch_tracker_formal.sv
pdr: read_slang --top bdn_fetch_tracker_formal -G TRACKER_COUNT=2 -G TIMEOUT=1 bdn_pkg.sv bdn_fetch_pkg.sv bdn_skid.sv bdn_fifo.sv bdn_fetch_tracker.sv bdn_fetch_tracker_formal.sv
cover: read_slang --top bdn_fetch_tracker_formal -G TRACKER_COUNT=2 -G TIMEOUT=1 bdn_pkg.sv bdn_fetch_pkg.sv bdn_skid.sv bdn_fifo.sv bdn_fetch_tracker.sv bdn_fetch_tracker_formal.sv
prep -top bdn_fetch_tracker_formal

[files]
rtl/bdn_pkg.sv
rtl/units/bdn_fetch_pkg.sv
rtl/lib/bdn_skid.sv
rtl/lib/bdn_fifo.sv
rtl/units/bdn_fetch_tracker.sv
dv/formal/fetch_tracker/bdn_fetch_tracker_formal.sv

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top bdn_fetch_tracker_formal bdn_pkg.sv bdn_fetch_pkg.sv bdn_skid.sv bdn_fifo.sv bdn_fetch_tracker.sv bdn_fetch_tracker_formal.sv
prep -top bdn_fetch_tracker_formal

[files]
rtl/bdn_pkg.sv
rtl/units/bdn_fetch_pkg.sv
rtl/lib/bdn_skid.sv
rtl/lib/bdn_fifo.sv
rtl/units/bdn_fetch_tracker.sv
dv/formal/fetch_tracker/bdn_fetch_tracker_formal.sv

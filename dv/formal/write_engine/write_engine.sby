# The write engine at two record entries, two line slots and four write IDs.
# prove: full proof with abc pdr. bmc: the same properties to a bounded depth.
[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top bdn_write_engine_formal bdn_pkg.sv bdn_skid.sv bdn_fifo.sv bdn_arbiter.sv bdn_ram_1r1w_free.sv bdn_write_engine_tracker.sv bdn_write_engine.sv bdn_write_engine_formal.sv
prep -top bdn_write_engine_formal

[files]
rtl/bdn_pkg.sv
rtl/lib/bdn_skid.sv
rtl/lib/bdn_fifo.sv
rtl/lib/bdn_arbiter.sv
dv/formal/write_engine/bdn_ram_1r1w_free.sv
rtl/units/bdn_write_engine_tracker.sv
rtl/units/bdn_write_engine.sv
dv/formal/write_engine/bdn_write_engine_formal.sv

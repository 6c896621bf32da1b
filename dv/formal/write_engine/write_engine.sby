[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top bdn_write_engine_formal bdn_pkg.sv bdn_skid.sv bdn_fifo.sv bdn_arbiter.sv bdn_ram_1r1w_free.sv bdn_write_engine_tracker.sv bdn_write_engine.sv bdn_header_cache.sv bdn_header_mgr.sv bdn_write_engine_formal.sv
prep -top bdn_write_engine_formal

[files]
rtl/bdn_pkg.sv
rtl/lib/bdn_skid.sv
rtl/lib/bdn_fifo.sv
rtl/lib/bdn_arbiter.sv
dv/formal/write_engine/bdn_ram_1r1w_free.sv
rtl/units/bdn_write_engine_tracker.sv
rtl/units/bdn_write_engine.sv
rtl/units/bdn_header_cache.sv
rtl/units/bdn_header_mgr.sv
dv/formal/write_engine/bdn_write_engine_formal.sv

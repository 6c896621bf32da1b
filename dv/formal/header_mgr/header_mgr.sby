[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top bdn_header_mgr_formal bdn_pkg.sv bdn_skid.sv bdn_fifo.sv bdn_ram_sp.sv bdn_ram_1r1w.sv bdn_header_cache.sv bdn_header_mgr.sv bdn_header_mgr_formal.sv
prep -top bdn_header_mgr_formal

[files]
rtl/bdn_pkg.sv
rtl/lib/bdn_skid.sv
rtl/lib/bdn_fifo.sv
rtl/lib/bdn_ram_sp.sv
rtl/lib/bdn_ram_1r1w.sv
rtl/units/bdn_header_cache.sv
rtl/units/bdn_header_mgr.sv
dv/formal/header_mgr/bdn_header_mgr_formal.sv

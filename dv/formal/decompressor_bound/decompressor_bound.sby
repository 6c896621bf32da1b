[tasks]
free
cover

[options]
free: mode prove
cover: mode cover
cover: depth 24

[engines]
free: abc pdr
cover: smtbmc yices

[script]
read_slang --top bdn_decompressor_bound_formal -G ROWS=2 -G COLS=4 -G BOUND=4 -G HOLDS=0 bdn_pkg.sv bdn_fifo.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_decompressor_bound_formal.sv
prep -top bdn_decompressor_bound_formal

[files]
rtl/bdn_pkg.sv
rtl/lib/bdn_fifo.sv
rtl/units/bdn_decompressor_parser.sv
rtl/units/bdn_decompressor_lane.sv
dv/formal/decompressor_bound/bdn_decompressor_bound_formal.sv

[tasks]
free
held
cover

[options]
free: mode prove
held: mode bmc
held: depth 20
cover: mode cover
cover: depth 24

[engines]
free: abc pdr
held: abc bmc3
cover: smtbmc yices

[script]
free: read_slang --top bdn_decompressor_bound_formal -G ROWS=2 -G COLS=4 -G BOUND=4 -G HOLDS=0 bdn_pkg.sv bdn_fifo.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_decompressor_bound_formal.sv
held: read_slang --top bdn_decompressor_bound_formal -G ROWS=2 -G COLS=4 -G BOUND=8 -G HOLDS=1 bdn_pkg.sv bdn_fifo.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_decompressor_bound_formal.sv
cover: read_slang --top bdn_decompressor_bound_formal -G ROWS=2 -G COLS=4 -G BOUND=4 -G HOLDS=0 bdn_pkg.sv bdn_fifo.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_decompressor_bound_formal.sv
prep -top bdn_decompressor_bound_formal

[files]
rtl/bdn_pkg.sv
rtl/lib/bdn_fifo.sv
rtl/units/bdn_decompressor_parser.sv
rtl/units/bdn_decompressor_lane.sv
dv/formal/decompressor_bound/bdn_decompressor_bound_formal.sv

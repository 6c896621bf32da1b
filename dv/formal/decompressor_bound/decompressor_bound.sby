[tasks]
prove
small
cover

[options]
prove: mode prove
small: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
small: abc pdr
cover: smtbmc yices

[script]
prove: read_slang --top bdn_decompressor_bound_formal bdn_pkg.sv bdn_fifo.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_decompressor_bound_formal.sv
small: read_slang --top bdn_decompressor_bound_formal -G ROWS=2 -G COLS=4 -G BOUND=12 bdn_pkg.sv bdn_fifo.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_decompressor_bound_formal.sv
cover: read_slang --top bdn_decompressor_bound_formal bdn_pkg.sv bdn_fifo.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_decompressor_bound_formal.sv
prep -top bdn_decompressor_bound_formal

[files]
rtl/bdn_pkg.sv
rtl/lib/bdn_fifo.sv
rtl/units/bdn_decompressor_parser.sv
rtl/units/bdn_decompressor_lane.sv
dv/formal/decompressor_bound/bdn_decompressor_bound_formal.sv

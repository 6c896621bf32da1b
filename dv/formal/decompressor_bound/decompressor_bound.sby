[tasks]
free
held
free_block
held_block
cover
cover_held
cover_block

[options]
free: mode prove
free: depth 6
held: mode prove
held: depth 12
free_block: mode prove
free_block: depth 22
held_block: mode prove
held_block: depth 30
cover: mode cover
cover: depth 24
cover_held: mode cover
cover_held: depth 24
cover_block: mode cover
cover_block: depth 26

[engines]
smtbmc yices

[script]
free: read_slang --top bdn_decompressor_bound_formal -G ROWS=2 -G COLS=4 -G BOUND=4 -G HOLDS=0 bdn_pkg.sv bdn_fifo.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_decompressor_bound_formal.sv
held: read_slang --top bdn_decompressor_bound_formal -G ROWS=2 -G COLS=4 -G BOUND=10 -G HOLDS=1 bdn_pkg.sv bdn_fifo.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_decompressor_bound_formal.sv
free_block: read_slang --top bdn_decompressor_bound_formal -G ROWS=4 -G COLS=32 -G BOUND=20 -G HOLDS=0 bdn_pkg.sv bdn_fifo.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_decompressor_bound_formal.sv
held_block: read_slang --top bdn_decompressor_bound_formal -G ROWS=4 -G COLS=32 -G BOUND=28 -G HOLDS=1 bdn_pkg.sv bdn_fifo.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_decompressor_bound_formal.sv
cover: read_slang --top bdn_decompressor_bound_formal -G ROWS=2 -G COLS=4 -G BOUND=4 -G HOLDS=0 bdn_pkg.sv bdn_fifo.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_decompressor_bound_formal.sv
cover_held: read_slang --top bdn_decompressor_bound_formal -G ROWS=2 -G COLS=4 -G BOUND=10 -G HOLDS=1 bdn_pkg.sv bdn_fifo.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_decompressor_bound_formal.sv
cover_block: read_slang --top bdn_decompressor_bound_formal -G ROWS=4 -G COLS=32 -G BOUND=20 -G HOLDS=0 bdn_pkg.sv bdn_fifo.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_decompressor_bound_formal.sv
prep -top bdn_decompressor_bound_formal

[files]
rtl/bdn_pkg.sv
rtl/lib/bdn_fifo.sv
rtl/units/bdn_decompressor_parser.sv
rtl/units/bdn_decompressor_lane.sv
dv/formal/decompressor_bound/bdn_decompressor_bound_formal.sv

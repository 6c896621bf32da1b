[tasks]
bound
cover

[options]
bound: mode bmc
bound: depth 40
cover: mode cover
cover: depth 24

[engines]
bound: abc bmc3
cover: smtbmc yices

[script]
bound: read_slang --top bdn_decompressor_unit_formal -G ROWS=2 -G COLS=4 -G BITS=4 -G DEPTH_NARROW=3 -G DEPTH_WIDE=4 -G K_START_NARROW=1 -G K_START_WIDE=1 -G K_MAX_NARROW=2 -G K_MAX_WIDE=3 -G ESCAPE=4 -G BEAT_NARROW=4 -G BEAT_WIDE=2 -G BOUND=30 -f rtl/bdn_fbc.f bdn_decompressor_unit_formal.sv
cover: read_slang --top bdn_decompressor_unit_formal -G ROWS=2 -G COLS=4 -G BITS=4 -G DEPTH_NARROW=3 -G DEPTH_WIDE=4 -G K_START_NARROW=1 -G K_START_WIDE=1 -G K_MAX_NARROW=2 -G K_MAX_WIDE=3 -G ESCAPE=4 -G BEAT_NARROW=4 -G BEAT_WIDE=2 -G BOUND=12 -f rtl/bdn_fbc.f bdn_decompressor_unit_formal.sv
prep -top bdn_decompressor_unit_formal

[files]
rtl rtl
dv/formal/decompressor_unit/bdn_decompressor_unit_formal.sv

[tasks]
bmc
stall
raw
constant
cover
units
units_hold
units_two
units_cover

[options]
bmc: mode bmc
bmc: depth 26
stall: mode bmc
stall: depth 28
raw: mode bmc
raw: depth 26
constant: mode bmc
constant: depth 26
cover: mode cover
cover: depth 30
units: mode bmc
units: depth 43
units_hold: mode bmc
units_hold: depth 30
units_two: mode bmc
units_two: depth 36
units_cover: mode cover
# Look for the covers at step 42 only. Each of them holds from the decode on,
# and a search from step 0 stalls proving the steps before it unreachable.
units_cover: depth 43
units_cover: skip 42

[engines]
bmc: smtbmc bitwuzla
stall: smtbmc bitwuzla
raw: smtbmc bitwuzla
constant: smtbmc bitwuzla
cover: smtbmc yices
units: abc bmc3
units_hold: abc bmc3
units_two: abc bmc3
units_cover: smtbmc yices

[script]
bmc: read_slang --top bdn_codec_roundtrip_formal -f rtl/bdn_fbc.f bdn_codec_roundtrip_formal.sv
cover: read_slang --top bdn_codec_roundtrip_formal -G STALLS=6 -G RESIDUAL_DEPTH=2 -f rtl/bdn_fbc.f bdn_codec_roundtrip_formal.sv
stall: read_slang --top bdn_codec_roundtrip_formal -G STALLS=2 -G RESIDUAL_DEPTH=2 -f rtl/bdn_fbc.f bdn_codec_roundtrip_formal.sv
raw: read_slang --top bdn_codec_roundtrip_formal -G RECORD_MODE=2 -f rtl/bdn_fbc.f bdn_codec_roundtrip_formal.sv
constant: read_slang --top bdn_codec_roundtrip_formal -G RECORD_MODE=3 -f rtl/bdn_fbc.f bdn_codec_roundtrip_formal.sv
units: read_slang --top bdn_codec_units_formal -f rtl/bdn_fbc.f bdn_codec_units_formal.sv
units_hold: read_slang --top bdn_codec_units_formal -G HOLDS=4 -f rtl/bdn_fbc.f bdn_codec_units_formal.sv
units_two: read_slang --top bdn_codec_units_formal -G TILES=2 -G FINISH_BY=52 -f rtl/bdn_fbc.f bdn_codec_units_formal.sv
units_cover: read_slang --top bdn_codec_units_formal -f rtl/bdn_fbc.f bdn_codec_units_formal.sv
bmc: prep -top bdn_codec_roundtrip_formal
stall: prep -top bdn_codec_roundtrip_formal
raw: prep -top bdn_codec_roundtrip_formal
constant: prep -top bdn_codec_roundtrip_formal
cover: prep -top bdn_codec_roundtrip_formal
units: prep -top bdn_codec_units_formal
units: flatten
units: opt -full
units: techmap
units: opt -fast
units: setundef -anyseq
units_hold: prep -top bdn_codec_units_formal
units_hold: flatten
units_hold: opt -full
units_hold: techmap
units_hold: opt -fast
units_hold: setundef -anyseq
units_two: prep -top bdn_codec_units_formal
units_two: flatten
units_two: opt -full
units_two: techmap
units_two: opt -fast
units_two: setundef -anyseq
units_cover: prep -top bdn_codec_units_formal

[files]
rtl rtl
dv/formal/codec_roundtrip/bdn_codec_roundtrip_formal.sv
dv/formal/codec_roundtrip/bdn_codec_units_formal.sv

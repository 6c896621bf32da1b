[tasks]
bmc
stall
raw
constant
cover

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

[engines]
bmc: smtbmc bitwuzla
stall: smtbmc bitwuzla
raw: smtbmc bitwuzla
constant: smtbmc bitwuzla
cover: smtbmc yices

[script]
bmc: read_slang --top bdn_codec_roundtrip_formal bdn_pkg.sv bdn_ram_1r1w.sv bdn_fifo.sv bdn_compressor_lane.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_codec_roundtrip_formal.sv
cover: read_slang --top bdn_codec_roundtrip_formal -G STALLS=6 -G RESIDUAL_DEPTH=2 bdn_pkg.sv bdn_ram_1r1w.sv bdn_fifo.sv bdn_compressor_lane.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_codec_roundtrip_formal.sv
stall: read_slang --top bdn_codec_roundtrip_formal -G STALLS=2 -G RESIDUAL_DEPTH=2 bdn_pkg.sv bdn_ram_1r1w.sv bdn_fifo.sv bdn_compressor_lane.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_codec_roundtrip_formal.sv
raw: read_slang --top bdn_codec_roundtrip_formal -G RECORD_MODE=2 bdn_pkg.sv bdn_ram_1r1w.sv bdn_fifo.sv bdn_compressor_lane.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_codec_roundtrip_formal.sv
constant: read_slang --top bdn_codec_roundtrip_formal -G RECORD_MODE=3 bdn_pkg.sv bdn_ram_1r1w.sv bdn_fifo.sv bdn_compressor_lane.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_codec_roundtrip_formal.sv
prep -top bdn_codec_roundtrip_formal

[files]
rtl/bdn_pkg.sv
rtl/lib/bdn_ram_1r1w.sv
rtl/lib/bdn_fifo.sv
rtl/units/bdn_compressor_lane.sv
rtl/units/bdn_decompressor_parser.sv
rtl/units/bdn_decompressor_lane.sv
dv/formal/codec_roundtrip/bdn_codec_roundtrip_formal.sv

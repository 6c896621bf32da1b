[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 26
cover: mode cover
cover: depth 30

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top bdn_codec_roundtrip_formal bdn_pkg.sv bdn_ram_1r1w.sv bdn_fifo.sv bdn_compressor_lane.sv bdn_decompressor_parser.sv bdn_decompressor_lane.sv bdn_codec_roundtrip_formal.sv
prep -top bdn_codec_roundtrip_formal

[files]
rtl/bdn_pkg.sv
rtl/lib/bdn_ram_1r1w.sv
rtl/lib/bdn_fifo.sv
rtl/units/bdn_compressor_lane.sv
rtl/units/bdn_decompressor_parser.sv
rtl/units/bdn_decompressor_lane.sv
dv/formal/codec_roundtrip/bdn_codec_roundtrip_formal.sv

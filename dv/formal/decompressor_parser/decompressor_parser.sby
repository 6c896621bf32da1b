[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang --top bdn_decompressor_parser_formal bdn_pkg.sv bdn_decompressor_parser.sv bdn_decompressor_parser_formal.sv
prep -top bdn_decompressor_parser_formal

[files]
rtl/bdn_pkg.sv
rtl/units/bdn_decompressor_parser.sv
dv/formal/decompressor_parser/bdn_decompressor_parser_formal.sv

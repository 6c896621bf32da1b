# The write engine at two record entries, two line slots and four write IDs,
# with a write timeout of 3 cycles and IDs that expire after two write
# timeouts. prove is a full proof by k-induction (depth 3) over the
# strengthening invariants in the harness.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang --top bdn_write_engine_formal bdn_pkg.sv bdn_skid.sv bdn_fifo.sv bdn_arbiter.sv bdn_ram_1r1w_free.sv bdn_write_engine_tracker.sv bdn_write_id_pool.sv bdn_write_engine.sv bdn_write_engine_formal.sv
prep -top bdn_write_engine_formal

[files]
rtl/bdn_pkg.sv
rtl/lib/bdn_skid.sv
rtl/lib/bdn_fifo.sv
rtl/lib/bdn_arbiter.sv
dv/formal/write_engine/bdn_ram_1r1w_free.sv
rtl/units/bdn_write_engine_tracker.sv
rtl/units/bdn_write_id_pool.sv
rtl/units/bdn_write_engine.sv
dv/formal/write_engine/bdn_write_engine_formal.sv

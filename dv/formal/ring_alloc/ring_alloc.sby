[tasks]
luma
chroma
cover

[options]
luma: mode prove
luma: depth 1
chroma: mode prove
chroma: depth 1
cover: mode cover
cover: depth 12

[engines]
luma: smtbmc bitwuzla
chroma: smtbmc bitwuzla
cover: smtbmc yices

[script]
luma: read_slang --top bdn_ring_alloc_formal -G PLANE=0 -G REGION=7 -G INVARIANTS=1 bdn_pkg.sv bdn_ring_alloc.sv bdn_ring_alloc_formal.sv
chroma: read_slang --top bdn_ring_alloc_formal -G PLANE=1 -G REGION=7 -G INVARIANTS=1 bdn_pkg.sv bdn_ring_alloc.sv bdn_ring_alloc_formal.sv
cover: read_slang --top bdn_ring_alloc_formal -G PLANE=0 -G REGION=7 bdn_pkg.sv bdn_ring_alloc.sv bdn_ring_alloc_formal.sv
prep -top bdn_ring_alloc_formal

[files]
rtl/bdn_pkg.sv
rtl/units/bdn_ring_alloc.sv
dv/formal/ring_alloc/bdn_ring_alloc_formal.sv

Tile format
===========

This document defines the compressed tile record and the tile header bit for
bit. The Python model in ``dv/model`` and the RTL are both written from it, and
where they disagree this text decides.

Tiles and samples
-----------------

A tile is 32 samples wide and 4 rows high. A luma tile holds 32 Y samples per
row. A chroma tile holds 16 interleaved CbCr pairs per row, so even columns are
Cb and odd columns are Cr, exactly as NV12 and P010 store them. The job selects
the sample depth ``d``: 8 bits (NV12) or 10 bits (P010). A P010 sample sits in
bits 15 to 6 of its 16-bit container, and bits 5 to 0 are dropped on write and
read back as zero.

We write ``s[y][x]`` for the sample in row ``y`` (0 to 3) and column ``x`` (0
to 31) of a tile, and ``D`` for the component distance, which is 1 for luma
and 2 for chroma.

Prediction
----------

Every sample is predicted from same-component neighbours inside its own tile.
The prediction ``p`` of ``s[y][x]`` is:

=============  ==========  ==================================================
Row            Column      Prediction
=============  ==========  ==================================================
``y = 0``      ``x < D``   mid-scale, ``2^(d-1)`` (128 or 512)
``y = 0``      ``x >= D``  left, ``a = s[0][x-D]``
``y > 0``      ``x < D``   above, ``b = s[y-1][x]``
``y > 0``      ``x >= D``  ``MED(a, b, c)`` with ``a = s[y][x-D]``,
                           ``b = s[y-1][x]``, ``c = s[y-1][x-D]``
=============  ==========  ==================================================

The median edge predictor is ``MED(a, b, c) = min(a, b)`` when
``c >= max(a, b)``, ``max(a, b)`` when ``c <= min(a, b)``, and ``a + b - c``
otherwise. The last case always lies between ``min(a, b)`` and ``max(a, b)``,
so no clamping is needed.

Residual mapping
----------------

The residual is ``r = (s - p) mod 2^d``, taken into the signed range
``[-2^(d-1), 2^(d-1) - 1]`` by subtracting ``2^d`` when ``r >= 2^(d-1)``. It is
then zigzag-mapped to ``m = 2r`` for ``r >= 0`` and ``m = -2r - 1`` for
``r < 0``, so every ``m`` fits in ``d`` bits. The decoder inverts the map and
adds modulo ``2^d``.

Rice coding
-----------

Each tile row is one substream of 32 codewords, coded as 16 pairs. Pair ``i``
holds columns ``2i`` and ``2i+1``. The Rice parameter ``k`` is constant over a
pair.

A value ``m`` has the quotient ``q = m >> k``. When ``q < 16`` its unary part
is ``q`` one bits followed by one zero bit, and its remainder is the low ``k``
bits of ``m``. When ``q >= 16`` the value escapes: its unary part is 16 one
bits with no terminating zero, and its remainder is all ``d`` bits of ``m``.

A pair is written as the unary part of the first value, the unary part of the
second value, the remainder of the first value and the remainder of the second
value, in that order. A parser therefore finds both quotients by scanning for
the first two zero bits (or 16 ones) without knowing ``k``, and the pair's
length is known before any remainder is read. The longest pair is
``2 * (16 + d)`` bits.

The parameter starts every substream at ``k = 2`` for 8-bit tiles and
``k = 4`` for 10-bit tiles, and steps after each pair from the pair's two
quotients alone (an escape counts as a quotient of 16):

==========================  ===============================
Quotient sum ``q0 + q1``    Parameter for the next pair
==========================  ===============================
0                           ``max(k - 1, 0)``
1 or 2                      ``k``
3 or more                   ``min(k + 1, d - 1)``
==========================  ===============================

These start values and thresholds were fixed before the RTL was written.
``make tune`` codes the test frames with the neighbouring start values and
thresholds and prints the total record size of each choice.

Bit order
---------

A record is a sequence of bits numbered from 0. Bit ``i`` of a record is bit
``i mod 128`` of 128-bit word ``i / 128``, and byte ``j`` of a word holds bits
``8j + 7`` down to ``8j`` and sits at byte address ``16w + j`` of the record in
DRAM. Codeword bits are written in stream order: unary bits one after the
other, and a remainder least significant bit first.

Record
------

Every record begins with a 64-bit prefix:

=========  ==================================================
Bits       Field
=========  ==================================================
11:0       Length of substream 0 (row 0) in bits
23:12      Length of substream 1
35:24      Length of substream 2
47:36      Length of substream 3
63:48      CRC-16
=========  ==================================================

There are three kinds of record.

A *compressed* record holds the four substreams back to back from bit 64, with
no padding between them, then zeros up to the end of its last 256-bit sector.
Its size is ``64 + L0 + L1 + L2 + L3`` bits. Each length lies between 32 and
``16 * 2 * (16 + d)`` bits.

A *raw* record has every length equal to ``32 * d`` and holds the 128 samples
from bit 64, row by row and column by column, ``d`` bits each, least
significant bit first. Its size is the raw size, 1,088 bits at 8 bits and
1,344 bits at 10 bits, in 5 or 6 sectors.

A *constant* record has every length equal to zero. It holds two ``d``-bit
values at bits 64 and ``64 + d``: the tile's single value twice for luma, and
Cb then Cr for chroma. It is one sector long.

The compressor emits a constant record when every sample of each component is
equal. Otherwise it emits a compressed record when its size is less than the
raw size, and a raw record when the compressed size reaches the raw size (an
equal size gives a raw record). A compressed record takes 1 to 5 sectors at 8
bits and 1 to 6 sectors at 10 bits.

The sector count of a record is ``ceil(size / 256)``. All bits from the end of
the record to the end of its last sector are zero.

CRC
---

The CRC is CRC-16 with the CCITT polynomial ``x^16 + x^12 + x^5 + 1``
(``0x1021``), no reflection and no final inversion. It runs over every bit of
the sectors that the prefix implies (5 or 6 for raw, 1 for constant, and
``ceil((64 + L0 + L1 + L2 + L3) / 256)`` for compressed), in record bit order,
with bits 63 to 48 taken as zero. For each bit ``b`` the register ``c`` becomes
``(c << 1) ^ 0x1021`` when ``c[15] ^ b`` is one and ``c << 1`` otherwise.

The register starts from a seed that ties the record to its place::

    seed = 0xFFFF ^ {plane, row[8:0], col[5:0]} ^ (frame_tag << 8)

where ``plane`` is 0 for luma and 1 for chroma, ``row`` and ``col`` are the
tile's position in tiles, and ``frame_tag`` is the 8-bit tag of the frame the
tile belongs to. A record read from the wrong slot or left from another frame
fails its check.

Header
------

Every tile has a 16-bit header:

=========  ==================================================
Bits       Field
=========  ==================================================
1:0        Mode: 0 invalid, 1 compressed, 2 raw, 3 constant
4:2        Sector count (1 to 6)
12:5       Frame tag
14:13      Reserved, zero
15         Parity, chosen so that the XOR of all 16 bits is zero
=========  ==================================================

A cleared header reads as mode invalid with even parity, so a header buffer
filled with zeros describes a frame of invalid tiles.

A header is valid for a reference read when its parity is even, its reserved
bits are zero, its frame tag equals the job's reference tag, and its mode and
sector count agree: compressed with 1 to 5 sectors (8 bits) or 1 to 6
(10 bits), raw with exactly 5 (8 bits) or 6 (10 bits), and constant with 1.
A header with mode invalid and even parity is a tile that was never written or
was invalidated.

The checks are made in this order, and the first that fails gives the cause:
parity and reserved bits (header), mode invalid (header), frame tag (header
frame tag), then mode and sector count (header).

Record checks
-------------

A decompressor checks, in order:

#. The prefix against the header. The lengths must match the mode (all zero
   for constant, all ``32 * d`` for raw, each 32 to ``32 * (16 + d)`` for
   compressed) and imply the header's sector count. Four lengths of
   ``32 * d`` never agree with a compressed header, because a compressed
   record is always shorter than the raw size.
#. The CRC over the sectors that the prefix implies.
#. After parsing, each substream's consumed length against its prefix length.

The loaded record is the ``2 * sectors`` words that the header counts. Bits
read past its end read as zero, so a corrupt record still parses exactly 32
codewords per row and every tile finishes in a bounded time. A decoded value
whose quotient and remainder reach ``2^d`` or more is cut to its low ``d``
bits before the zigzag map is undone, and a luma constant record whose two
values differ decodes to its first value.

Example
-------

A luma row 0 of 8-bit samples that starts ``130 131 131 129`` predicts 128,
130, 131 and 131, giving residuals 2, 1, 0 and -2 and mapped values 4, 2, 0
and 3. With ``k = 2`` the first pair has quotients 1 and 0 and is written
``10 0 00 01`` (unary, unary, remainder 0, remainder 2 with least significant
bit first). The quotient sum is 1, so the next pair also uses ``k = 2``: its
values 0 and 3 are written ``0 0 00 11``.

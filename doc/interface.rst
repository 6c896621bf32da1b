Interface
=========

The block has one clock, one active-low reset, a 128-bit AXI4 slave port
toward the codec, a 128-bit AXI4 master port toward DRAM, an APB4 register
port and one interrupt. This document gives everything that is seen at those
ports. The record and header formats are in the tile format document.

Ports
-----

Ports keep the AMBA signal names behind an interface prefix (``s_axi_`` for
the codec, ``m_axi_`` for DRAM, plain names for APB).

=================  =====  =====  ==============================================
Port               Dir    Width  Meaning
=================  =====  =====  ==============================================
``clk``            in     1      Block clock, 400 MHz
``rst_n``          in     1      Asynchronous reset, active low
``s_axi_aw*``      in     \-     Codec write address: ``id`` (6), ``addr`` (32),
                                 ``len`` (8), ``size`` (3), ``burst`` (2),
                                 ``valid``, and ``awready`` out
``s_axi_w*``       in     \-     Codec write data: ``data`` (128), ``strb``
                                 (16), ``last``, ``valid``, and ``wready`` out
``s_axi_b*``       out    \-     Codec write response: ``id``, ``resp``,
                                 ``valid``, and ``bready`` in
``s_axi_ar*``      in     \-     Codec read address, as ``aw``
``s_axi_r*``       out    \-     Codec read data: ``id``, ``data``, ``resp``,
                                 ``last``, ``valid``, and ``rready`` in
``m_axi_aw*``      out    \-     DRAM write address: ``id`` (6), ``addr``
                                 (40), ``len``, ``size``, ``burst``,
                                 ``valid``, and ``awready`` in
``m_axi_w*``       out    \-     DRAM write data
``m_axi_b*``       in     \-     DRAM write response
``m_axi_ar*``      out    \-     DRAM read address
``m_axi_r*``       in     \-     DRAM read data
``paddr``          in     12     APB address
``psel``           in     1      APB select
``penable``        in     1      APB enable
``pwrite``         in     1      APB write
``pwdata``         in     32     APB write data
``pstrb``          in     4      APB write strobes
``pprot``          in     3      APB protection, ignored
``pready``         out    1      APB ready
``prdata``         out    32     APB read data
``pslverr``        out    1      APB error
``irq``            out    1      Interrupt, level, active high
=================  =====  =====  ==============================================

AXI signals that are not listed (lock, cache, prot, qos, region, user) are not
present. The interconnect must tie them off.

Aperture
--------

The codec sees the frames through a 32 MiB aperture, and address bit 25
carries the parity of the frame that an access belongs to. Address bits above
bit 25 are ignored. The fields are placed at fixed bits:

========  =================================  =================================
Bits      8-bit job (NV12)                   10-bit job (P010)
========  =================================  =================================
25        Frame parity                       Frame parity
24        Surface (0 target, 1 reference)    Surface (0 target, 1 reference)
23        Plane (0 luma, 1 chroma)           Plane (0 luma, 1 chroma)
22:14     Tile row                           Tile row
13        Must be zero                       Tile column bit 5
12:8      Tile column bits 5 to 1            Tile column bits 4 to 0
7         Tile column bit 0                  Byte within tile bit 7
6:0       Byte within tile                   Byte within tile bits 6 to 0
========  =================================  =================================

A tile is 128 bytes at 8 bits and 256 bytes in P010. Row ``r`` of a tile
starts at byte ``32r`` (8-bit) or ``64r`` (P010). A luma tile row holds 32
samples. A chroma tile row holds 16 CbCr pairs. An 8-bit sample takes one
byte. A P010 sample takes two bytes, little-endian, with the value in bits 15
to 6. The low six bits are dropped on write and read back as zero.

Writes go to the target surface and reads to the reference surface. A frame is
``width_tiles`` tiles wide (1 to 64) and ``height_rows`` luma tile rows high
(1 to 512, even). The chroma plane has ``height_rows / 2`` tile rows of the
same width.

Software gives every job a frame parity in ``FORMAT.frame_parity`` and flips
it from one job to the next. The codec sets bit 25 of every read and write to
the parity of the frame it is coding. The aperture compares the bit with the
active job's parity when it sees the address, and that decides what happens to
the burst. The frame counts as written once every target tile has been written
or rejected at least once (see Jobs).

===========================  =========  =======================================
Active job                   Bit 25     Outcome
===========================  =========  =======================================
Frame not yet written        Equal      Served by the burst rules below
Frame not yet written        Differs    SLVERR, as a late access of the
                                        previous frame
Frame written                Equal      Served by the burst rules below, and
                                        the job completes only after it
Frame written                Differs    Held (AWREADY or ARREADY low) until
                                        the job completes, then decided again
                                        against the next job
None, or aborting            Either     SLVERR
===========================  =========  =======================================

A burst refused this way touches nothing. A write's data is dropped, no tile
is invalidated, the bitmap is not updated and no fault is logged. A read
returns ``len + 1`` beats of zeros with SLVERR and adds one to the
illegal-read counter. Every burst is also held while the bitmap is cleared at
job start and in the two cycles before a job completes, so that no burst is
taken across the switch.

Burst rules
-----------

A codec burst is legal when all of the following hold:

* the burst type is INCR and the size is 16 bytes,
* it starts on a tile boundary and covers whole tiles, so ``len + 1`` is a
  multiple of 8 (8-bit) or 16 (P010),
* all its tiles lie in one tile row of the frame, inside the frame width and
  height of its plane,
* a write uses the target surface and sets every strobe of every beat, and a
  read uses the reference surface,
* a job is active and not aborting, and bit 25 equals its frame parity.

A legal write is compressed tile by tile. Its B response (OKAY) is given once
its last tile sits in the compressor's input buffer. An illegal write that the
job accepted (by the parity rule above) is answered with SLVERR after its last
beat. Its data is dropped, each tile of the frame that it touched is
invalidated through the header path and a ``partial_write`` fault is logged
for the burst. It names the tile at the burst's start address, with the target
tag and the recovered bit clear. The tiles that an illegal write touched are
the frame's tiles whose bytes its addresses cover, as its burst type, size and
length give them. A write to the reference surface invalidates no tile.
A write whose strobes fail only in a later tile still answers
SLVERR, and the earlier tiles of the same burst are invalidated after their
records, so the last header written for each is invalid.

A legal read returns ``len + 1`` beats, row by row within each tile and tile
by tile. An illegal read returns ``len + 1`` beats of zeros with SLVERR, makes
no DRAM access and adds one to the illegal-read counter.

Ordering
--------

Read bursts are returned whole and in the order their AR handshakes
happened, whatever their IDs. Write responses are returned in the order of
the AW handshakes. Reads and writes are not ordered with each other, because
they address different surfaces.

The cases where requests meet on one tile or resource have these outcomes:

=====================================  ========================================
Case                                   Outcome
=====================================  ========================================
The same reference tile read twice     Both reads return the same data. When
                                       the second request reaches dispatch
                                       right behind the first, both are served
                                       by one decode.
A read of a tile whose prefetch is in  The read waits for the fill and is then
flight                                 served from the ring.
A read of a tile outside the windows   Served from DRAM through the miss
                                       buffer, never through the ring.
A target tile written twice            Both records are written in order. The
                                       second DRAM write waits for the first
                                       one's response, so the last write wins,
                                       and the header written last is the
                                       second one's.
A tile rewritten with the frame's own  Served by the same job, which completes
parity after every tile has been       only after that record and its header
written                                are written. This is how a rejected
                                       last tile is repaired.
An access of the next frame (other     The handshake waits until the job
parity) after every tile of the frame  completes. The access is then served by
has been written                       the next job, or answered with SLVERR
                                       when no job is armed or the armed job
                                       has the same parity as the old one.
An access of the other parity while    SLVERR. It is taken as a late access of
the frame is still being written       the previous frame, whose job has
                                       completed, so nothing lands in the
                                       running frame.
Abort                                  New bursts get SLVERR, queued reads
                                       return concealment with SLVERR, no new
                                       DRAM read or retry is issued, and the
                                       abort ends once every DRAM access has
                                       ended.
Reset                                  Every port is idle in reset and every
                                       valid output is low. The codec, the
                                       interconnect and DRAM are reset
                                       together with the block.
=====================================  ========================================

Read acceptance
---------------

The aperture takes a read address whenever it has room for the read and the
job does not hold it. Room is limited in three places, and ARREADY is low
while any of them is full:

=========================  =======  ===========================================
Limit                      Size     Counted from the AR handshake until
=========================  =======  ===========================================
Reads not yet returned     16       The read's last beat enters the R output
                                    register
Legal reads not yet split  8        The fetch engine has taken the read's last
                                    tile request
Tiles not yet returned     32       The tile's last beat enters the R output
                                    register
=========================  =======  ===========================================

Every read takes a place in the first limit, including one that is answered
with SLVERR. Only legal reads take a place in the second. A legal read is
split into one tile request per tile from the cycle after its handshake, at
most one request a cycle and only while fewer than 32 tiles are outstanding,
so the tile limit does not hold ARREADY directly. It holds back the split, and
the split queue then fills. A place is given back on the clock edge after it
is freed, so ARREADY can rise in the cycle after the oldest read's last beat
has entered the R output register.

For example, with 8-bit reads of four tiles, the first eight reads take all
32 tiles, the next eight wait in the split queue and the 17th read is held
until the first read has returned. With a first read of 32 tiles, reads 2 to
9 fill the split queue and the 10th read is held.

The R output register holds two beats. With RREADY high, the last beat that
frees a place is presented in the cycle in which ARREADY can rise, so at most
16 reads have had their AR handshake and not yet their RLAST handshake at the
end of any cycle. While RREADY is low, up to two beats of the oldest reads can
still wait in the register after their places have been given back. A read
can owe up to 256 beats (``len`` 255), and 16 reads up to 4,096 beats, but at
most 32 tiles (256 beats at 8 bits, 512 in P010) are in the fetch engine and
the decompressors at a time.

The queues behind the aperture never hold ARREADY on their own. The fetch
engine's lookup and dispatch queue and the aperture's route queue hold 32
tiles each, as many as the tile limit. The 16-entry miss buffer, the two
record slots and four-tile output queue of each decompressor and the 32 DRAM
read trackers only delay the return of tiles that have been requested.

ARREADY is also low in these cases, whatever the room:

=============================================  ================================
Case                                           ARREADY low until
=============================================  ================================
Reset                                          PREADY rises (see Registers)
Bitmap clear at job start                      The 768-cycle sweep has ended
Last two cycles of a job                       The job has completed
Frame written, bit 25 differs from the active  The job completes (see Jobs)
job's parity
=============================================  ================================

A read held by the job switch waits as long as the job runs, and the job runs
as long as the codec keeps writing tiles of its own parity.

A read held for room waits for the return of the oldest read, because reads
are returned in order. The time is set by the DRAM reads that the oldest
read's tiles need. With T the read timeout, counted as DRAM accesses below
gives it, a DRAM read has its last beat or its timeout within T of its address
handshake, and its tracker is free again within 2T, because a tracker whose
read timed out stays out of use for up to one more T.
A read that finds all 32 trackers busy therefore gets one within 2T unless
another read takes it first. Miss reads are given a free tracker first, then
verify reads, then the prefetcher's header row reads and fills. A tile's
longest wait depends on what its lookup found:

====================================  ========================  ==============
Found at lookup                       DRAM reads waited for     Longest wait
====================================  ========================  ==============
Present in the ring, or faulted       None                      No DRAM wait
In flight                             The fill                  3T
Miss, header in the header cache      Record read               3T
Miss, header not cached               Miss header read, then    6T
                                      record read
====================================  ========================  ==============

The tiles of one read wait in parallel. The miss buffer holds 16 tiles, so a
read with more than 16 missed tiles (an 8-bit read of up to 32 tiles in rows
the windows have left) takes them in two rounds and can wait up to 12T.

A fill that loses free trackers to miss and verify reads waits longer than
these times. Those reads belong to the other outstanding tiles (at most 31)
and to verify reads that earlier tiles have asked for. A missed tile whose
header line is already being read for another tile waits for that read instead
of reading the line again, and takes its header from that read's beat. The
block also does not bound the time DRAM takes to accept a read address (the
timeout starts at the handshake) or the cycles in which RREADY is low. Both
add to every time above, as does the decode and return of the tiles at one
beat a cycle at most.

During an abort, reads are still taken only when there is room. A new read is
answered with SLVERR, but it waits behind the queued reads. Those are
returned without waiting for DRAM, because the dispatch queue conceals every
tile that has not yet been dispatched, and a tile is dispatched with a
record load only once its record is in the ring or the miss buffer.

Faulted tiles
-------------

A read of a tile that failed any check returns the job's concealment values
with OKAY, or with SLVERR on every beat of that tile when ``conceal_slverr``
is set. The beats carry the concealment values in both cases. Luma samples
read back as ``conceal_y``. Chroma samples read back as ``conceal_cb`` in
even columns and ``conceal_cr`` in odd columns. An 8-bit job returns the low
eight bits of each value. The other tiles of the same burst are not affected.

The reference-side causes are found as follows:

=====  ====================  ===================================================
Cause  Name                  Found when
=====  ====================  ===================================================
1      CRC                   The CRC over the sectors that the prefix implies
                             fails
2      Length                See below
3      Header                The header fails its parity, has a reserved bit
                             set, has mode invalid, or has a mode and sector
                             count that disagree, or a verify read passes
4      Header frame tag      The header's frame tag differs from
                             ``reference_tag``
5      ECC                   A ring word has an uncorrectable error
6      Read timeout          A record read (fill or miss) ends in a timeout
7      Read error response   A record read ends with SLVERR or DECERR
8      Header row read       A header row read ends in an error response or a
                             timeout, which faults every tile of the row in the
                             frame, or a miss header read does, which faults
                             every tile of its header line in the frame
=====  ====================  ===================================================

A DRAM read fails when any of its beats carries SLVERR or DECERR.

A failed header read is not remembered once a later header row read of the
same row passes (when the window reaches it), so a read of another tile of a
failed miss header line can return its data after that tile's fault has been
logged. In the same way, a missed tile whose header reached the miss buffer, by a
lookup or a miss header read, before a failing header row read of its row
ended returns its data, although the row's failure logs it. A missed tile
whose header arrives after that failure is concealed.

A record whose prefix disagrees with its header (the first record check of
the tile format document) could be a corrupt record or a header with two
flipped bits that still passes its parity. Its tile is concealed at once, and
the fetch engine then reads the tile's slot once more with the sector count
that the prefix implies. When the CRC over that verify read passes, the header
was wrong and the fault is logged with cause 3 (header). When it fails, or the
verify read ends in an error response or a timeout, the record was wrong and
the fault is logged with cause 2 (length). A prefix that implies no legal
record (a length out of range, a zero length beside nonzero ones, or more
sectors than a compressed record can have at the job's depth) is logged with
cause 2 without a verify read. A length fault found after parsing, with a
prefix that agrees with its header and a good CRC, is also logged with cause 2
without a verify read. Its fault is known only at the end of the row that
fails the check. The tile's beats leave as its rows are reconstructed, so the
beats that left before that point carry the decoded samples with OKAY, and
only the rest of the tile is concealed. During an abort, verify reads that
have not been issued are not issued, and their faults are logged with cause 2.

Every fault on the reference side (causes 1 to 8) is logged once per tile and
job. Job control keeps one bit per reference tile, cleared with the
written-tile bitmap at job start, and drops any later record of a tile whose
bit is set, whatever its cause, so the first cause found for a tile is the one
logged. A header row read that fails therefore logs each tile of the row in
the frame once, and repeated reads of a faulted tile outside the windows add
no records. A record dropped by this rule is not counted in any register
and raises no interrupt. The bits are cleared in the same 768 cycles as the
bitmap, and the units' fault records wait until that sweep has ended. Faults
on the write side (causes 9 to 12) are logged per event, as the write path
section describes. Records of different tiles may reach the log in any order.
The two records of one failed write reach it in the order the write engine
sees the errors.

A header row read that ends in an error response or a timeout is logged with
cause 8 for every tile of the row in the frame, and those tiles read back
concealed. Every failed attempt of a record write is logged with cause 9
(error response) or 10 (timeout). The record of a first attempt has the
recovered bit set, because the write is made once more, and the record of a
second attempt that failed too has it clear. The tile's header is then written
as invalid. A failed attempt of a header line write is logged with cause 11,
whether it got an error response or timed out, at the position of the first
tile whose header the line write carries, with the recovered bit set in the
same way. A write response that arrives after its write has timed out is
ignored.

DRAM layout
-----------

Each surface has, per plane, a header buffer and a data buffer at 4 KiB
aligned bases from the job descriptor. Headers take two bytes per tile,
little-endian, with a row pitch of 64 tiles (128 bytes)::

    header address = header_base + row * 128 + col * 2
    slot address   = data_base + row * 16384 + col * 256

A record of ``n`` sectors occupies the first ``32n`` bytes of its slot. The
rest of the slot is never written or read.

DRAM accesses
-------------

All DRAM bursts are INCR with 16-byte beats and never cross a 4 KiB boundary.

============================  ========  ======================================
Access                        Beats     ID
============================  ========  ======================================
Record write                  2 to 12   Any ID of the write pool (0 to 63)
Header line write             1         Any ID of the write pool (0 to 63)
Header row read               8         ``{tracker (5), generation}``
Miss header read              1         ``{tracker (5), generation}``
Record read                   2 to 12   ``{tracker (5), generation}``
Verify read                   2 to 12   ``{tracker (5), generation}``
============================  ========  ======================================

A header line covers eight consecutive tiles of one tile row (16 bytes) and
its strobes are set for the headers it carries. At most 32 reads are
outstanding. Read data may return in any order across IDs and interleaved.

Every read ends with its last beat or with a timeout. The read timeout T is
the job's ``TIMEOUT.read_timeout``, counted in the cycles in which RREADY is
high, from the cycle after the AR handshake. A read times out when its last
beat has not been handshaken within the first T of those cycles. Outside reset
RREADY is low only while the block's two-beat response buffer is full, which
happens when read events wait for the ring or for the fault queue (the fault
queue waits, for example, while the fault log's filter is cleared at job
start). DRAM cannot answer in those cycles, so they are not counted. For
example, with T of 400 and RREADY low for 300 cycles after the AR handshake, a
last beat taken 650 cycles after the handshake is in time.

A read that timed out keeps its tracker out of use until its late data has
arrived or T more cycles with RREADY high have passed, and data whose
generation is stale is taken and dropped. A response whose ID names a tracker
that has no read issued (for example a second copy of a response that arrives
after the tracker was given a new tile and before its new read was accepted)
is dropped the same way, and so are beats that arrive for a tracker after its
read's last beat or timeout and before its next AR. Each dropped response adds
one to ``STALE_COUNT``, whatever its number of beats.

Record and header line writes share one pool of 64 IDs. The write engine
counts, for each ID, the writes that are still owed a response, timed-out
writes included, and it issues every write on an ID that has nothing owed.
Because DRAM answers the writes of one ID in issue order, a response is taken
for the newest write of its ID only when no earlier write of that ID is owed.
Any other response answers an earlier write and only lowers the count. Write
responses may come in any order across IDs. A write that gets SLVERR, DECERR
or no response within the write timeout is written once more, on a free ID if
there is one.
A write times out when its response has not been taken within
``write_timeout`` cycles after its AW handshake.

DRAM must answer every write within eight write timeouts of the job that
issued it, counted from its address handshake, or never. It must also answer
the writes of one ID in issue order and send at most one response per write.
Under these rules a header reaches DRAM only after an OKAY of its tile's data
write. A later response is outside these rules, and it may be taken for a
newer write on the same ID.

An ID whose newest write has been out that long is owed nothing more, so its
count returns to zero and the ID goes back to the pool. The engine keeps one
age per ID that advances once per period of a shared timer, and the ID comes
back within one more period. The period is the running job's write timeout,
but it is not shortened while any ID has a write owed. After a job with a
write timeout of 500 cycles, for example, a job with 100 cycles still ages the
IDs in periods of 500 until a cycle comes in which no write is owed. A dropped
response therefore holds its ID for nine periods at most. When every ID has a
write owed, the next write takes one of them in turn, and it then fails by
timeout unless the writes ahead of it are answered first. A count goes no
higher than three. Responses do not lower a count of three, which stays until
the ID ages out, because a higher count is not kept, so a write on an ID at
three can only time out. A reset of the block must also end the writes
outstanding in DRAM, because the counts start again at zero.

Registers
---------

Registers are 32 bits wide on the APB port. Every register reads zero after
reset except ``ID``. Accesses take two cycles with no
wait states, except just after reset. PREADY, AWREADY and ARREADY rise
together at the third rising clock edge after ``rst_n`` rises, and an APB
access started before then completes once PREADY rises. An access to an
unmapped offset, a write to a read-only register or a read of a write-only
register completes with PSLVERR and has no effect.
Write strobes are honoured per byte. PADDR bits 1:0 are ignored. Bits not
listed read as zero and ignore writes.

=======  =====================  ======  ==========================================
Offset   Name                   Access  Fields
=======  =====================  ======  ==========================================
0x000    ``ID``                 RO      ``0xBDF0_0001``
0x004    ``CTRL``               WO      bit 0 ``arm``, bit 1 ``abort``
0x008    ``STATUS``             RO      bit 0 ``active``, bit 1 ``armed``, bit 2
                                        ``drain``, bit 3 ``aborting``, bit 4
                                        ``parity`` (the active job's frame
                                        parity, 0 when no job is active)
0x00C    ``IRQ_STATUS``         W1C     bit 0 ``job_done``, bit 1
                                        ``fault_logged``, bit 2 ``abort_done``,
                                        bit 3 ``log_overflow``
0x010    ``IRQ_MASK``           RW      Same bits as ``IRQ_STATUS``, reset 0
0x014    ``JOB_COUNT``          RO      Jobs completed since reset
0x018    ``FAULT_LOG``          RO      Oldest fault record, removed by the read
0x01C    ``FAULT_OVERFLOW``     RO      Fault records lost to a full log
0x020    ``ECC_CORRECTED``      RO      Ring words corrected
0x024    ``STALE_COUNT``        RO      Stale DRAM read responses dropped
0x028    ``ILLEGAL_READS``      RO      Codec reads refused or illegal
                                        (answered with zeros and SLVERR)
0x02C    ``REFUSED_WRITES``     RO      Codec writes answered with SLVERR
0x040    ``FORMAT``             RW      bit 0 ``depth10``, bit 1
                                        ``conceal_slverr``, bit 2
                                        ``frame_parity``
0x044    ``FRAME``              RW      bits 6:0 ``width_tiles``, bits 25:16
                                        ``height_rows``
0x048    ``TAGS``               RW      bits 7:0 ``target_tag``, bits 15:8
                                        ``reference_tag``
0x04C    ``WINDOW``             RW      bits 6:0 luma ``window_rows`` (1 to 64),
                                        bits 14:8 luma ``trailing_rows`` (0 to
                                        ``window_rows`` - 1), bits 22:16 chroma
                                        ``window_rows`` (1 to 32), bits 30:24
                                        chroma ``trailing_rows`` (0 to
                                        ``window_rows`` - 1)
0x050    ``RING``               RW      bits 13:0 ``luma_sectors``, a multiple of
                                        4 from 64 to 8,128
0x054    ``TIMEOUT``            RW      bits 15:0 ``read_timeout``, bits 31:16
                                        ``write_timeout``, in cycles
0x058    ``CONCEAL``            RW      bits 9:0 ``conceal_y``, bits 19:10
                                        ``conceal_cb``, bits 29:20 ``conceal_cr``
0x060    ``TARGET_HEADER_Y``    RW      bits 27:0 base address bits 39:12
0x064    ``TARGET_HEADER_C``    RW      As above
0x068    ``TARGET_DATA_Y``      RW      As above
0x06C    ``TARGET_DATA_C``      RW      As above
0x070    ``REF_HEADER_Y``       RW      As above
0x074    ``REF_HEADER_C``       RW      As above
0x078    ``REF_DATA_Y``         RW      As above
0x07C    ``REF_DATA_C``         RW      As above
0x0C0    Active copy            RO      0x0C0 to 0x0FC mirror 0x040 to 0x07C
                                        for the active job. It keeps the last
                                        job's descriptor until the next job
                                        starts.
0x104    ``FAULT_COUNT``        RO      0x104 to 0x130, one per cause 1 to 12
                                        at ``0x100 + 4 * cause``
0x140    ``SECTORS_WRITTEN``    RO      Sectors of record writes issued to DRAM
0x144    ``SECTORS_READ``       RO      Sectors of record and verify reads
                                        issued to DRAM
0x148    ``RECORD_READS``       RO      Record and verify reads issued to DRAM
0x14C    ``HEADER_READS``       RO      Header row and miss header reads issued
0x150    ``TILES_HIT``          RO      Codec tile requests found present
0x154    ``TILES_MERGED``       RO      Codec tile requests that waited on a fill
0x158    ``TILES_MISSED``       RO      Codec tile requests read through the
                                        miss buffer
0x15C    ``TILES_FAULTED``      RO      Codec tile requests concealed at lookup
                                        from a known fault
=======  =====================  ======  ==========================================

The counter registers (0x014, 0x01C to 0x02C and 0x104 to 0x15C) are 32 bits
wide, count from reset and wrap. A read does not clear them. A DRAM access is counted
when its address handshake happens, so a retried write counts twice. Every tile
request of a legal codec read is counted in exactly one of ``TILES_HIT``,
``TILES_MERGED``, ``TILES_MISSED`` and ``TILES_FAULTED``, by the lookup that
classified it, including a request that later shares another request's decode.
``FAULT_COUNT`` counts the records that pass the once-per-tile rule above,
whether the log had room for them or not.

Registers 0x040 to 0x07C form the shadow descriptor. Software writes it and
then writes ``CTRL.arm``. The shadow becomes active at once when no job is
running, or when the running job completes, and ``STATUS.armed`` clears when
it does. An arm of an idle block starts the job in the cycle of its access,
so ``STATUS`` reads active from the next cycle. Writing the shadow while it
is armed changes the job that will start.

A ``FAULT_LOG`` word holds:

=======  ==============================
Bits     Field
=======  ==============================
5:0      Tile column
14:6     Tile row
15       Plane
23:16    Frame tag
27:24    Cause
28       Recovered
31       Valid (zero when the log is empty)
=======  ==============================

The causes are numbered as follows: 1 CRC, 2 length, 3 header, 4 header frame
tag, 5 ECC, 6 read timeout, 7 read error response, 8 header row read, 9 write
error response, 10 write timeout, 11 header write, 12 partial write.

The log holds 32 records. A record that finds the log full is dropped and
counted in ``FAULT_OVERFLOW``, except in a cycle in which a ``FAULT_LOG`` read
removes a record, because that read frees a place for it.

Jobs
----

A job is one target frame and its reference. It completes when every target
tile has been written or rejected at least once (the written-tile bitmap is
full), every data and header write has been acknowledged, every codec read
has been returned and every DRAM read has ended. ``IRQ_STATUS.job_done`` is
set at the end of the cycle in which the job completes, so ``irq`` (with the
bit unmasked) rises in the next cycle. ``STATUS.drain`` is set from
the moment the bitmap is full until the job completes. While it is set the
aperture still serves accesses of the job's own parity, so the codec can
repeat a rejected tile or rewrite one, and every such access keeps the job
running until it has been written. Accesses of the other parity are held,
because they belong to the next frame. The held accesses are served by the
next job when its ``CTRL.arm`` access completes no later than the cycle in
which the running job completes, because that job then takes over at the
completion. Otherwise the block becomes idle when the job completes, and the
held accesses and every later codec access up to the next arm are answered
with SLVERR.

The codec must not issue any access of frame N+1 before it has received the
response of every write of frame N. A held access blocks every later access
on its channel, because AXI takes addresses in order. An access of frame N+1
that arrives while frame N is still being written cannot be told from a late
access of frame N-1, which has the same parity, and is answered with SLVERR.
Likewise a repeat of frame N that arrives after its job has completed, while
frame N+1 is still being written, is answered with SLVERR and never reaches
frame N+1.

At job start the ring, the tile index and the header cache are emptied, the
windows start at row 0 and the bitmap is cleared. Clearing the bitmap takes
768 cycles, and every codec access is held meanwhile.

Writing ``CTRL.abort`` ends the active job and drops a job armed in the
shadow, so ``STATUS.armed`` clears. While ``STATUS.aborting`` is set, new
codec bursts are refused as described under Aperture. A read taken before the
abort returns every tile either with its data and OKAY or with the
concealment values and SLVERR on every beat. New DRAM requests stop in the
cycle of the ``CTRL.abort`` access, so no DRAM read address and no write retry
is presented after that cycle unless it was already presented in it. The rest
of the block takes the abort from the next cycle, in which ``STATUS.aborting``
is set, so a codec burst presented in the access cycle is handled as before
the abort. A write taken before
the abort is still compressed and
answered, its record is written to DRAM and its header follows the record's
OKAY as usual, so every tile in DRAM stays consistent with its header. No
write is tried a second time after the access. A failed attempt is logged
with the recovered bit clear (a first attempt whose retry was still waiting
gets its second record then, with the cause of the first), and the tile's
header is written as invalid. A retry whose AWVALID is already high in the
cycle of the ``CTRL.abort`` access cannot be withdrawn, so it completes its
handshake and is answered as usual. Its OKAY lets the tile's header be written
valid and logs nothing more, while an error response or a timeout logs its
second record with the recovered bit clear and the header is written as
invalid. A header line write whose retry is stopped gets its second record of
cause 11 in the same way, and the line is not written again. DRAM reads and
writes that have been issued are left to end (with their last beat or
response, or a timeout). A write attempt that timed out still counts as open
until its late response arrives or one more write timeout has passed. Once
every DRAM access has ended, ``IRQ_STATUS.abort_done``
is set and ``STATUS`` reads idle. Faults found during the drain are logged as
usual. An aborted job is not counted in ``JOB_COUNT``. The next job is
written and armed as after reset.
An arm written with the abort, or while it runs, is dropped. A job that
has not completed before the cycle of the ``CTRL.abort`` access is aborted,
even when its completion would fall in that cycle, and the job armed behind
it does not start.
With no job active or armed, an abort only sets ``abort_done``.

The interrupt is ``|(IRQ_STATUS & IRQ_MASK)``.

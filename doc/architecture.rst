Architecture
============

Bandon-FBC sits between a video codec and DRAM. The codec writes each
reconstructed frame into a tiled aperture, and we compress every 32x4 tile
losslessly on its way to DRAM. The codec reads its reference frame back
through the same aperture, and we serve those reads from a 256 KiB ring that
holds the motion-search window in compressed form. A prefetcher keeps the
ring ahead of the codec, so most reads never wait on DRAM. Everything runs on
one 400 MHz clock with one asynchronous reset, synchronized inside the top
level.

Units
-----

==========================  ======================  ==========================================
Unit                        Module                  Job
==========================  ======================  ==========================================
Aperture                    ``bdn_aperture``        Codec AXI4 slave, burst checks, P010
                                                    conversion, tile requests, in-order R and B
Compressor                  ``bdn_compressor``      Four row lanes at one sample per clock,
                                                    record assembly, CRC, raw and constant
Write engine                ``bdn_write_engine``    DRAM write channel, 16-record buffer, one
                                                    retry, write timeouts
Header manager              ``bdn_header_mgr``      Pending headers and combined header lines,
                                                    header cache for the reference windows
Ring tier                   ``bdn_ring``            Eight SECDED banks, two regions with
                                                    wraparound, tile index, windows, retirement
Prefetch and miss engine    ``bdn_fetch``           DRAM read channel with 32 trackers,
                                                    prefetch, demand lookup, merge, miss buffer,
                                                    in-order dispatch
Decompressor (two)          ``bdn_decompressor``    Record load and checks, four parsers, the
                                                    reconstruction wavefront at eight samples
                                                    per clock
Job control                 ``bdn_job_ctrl``        APB4 registers, shadowed descriptor, job
                                                    sequencing, abort, fault log, interrupt
==========================  ======================  ==========================================

The package ``bdn_pkg`` holds every shared width, the packed structs that
cross unit boundaries, and the CRC-16 and SECDED functions. The common
library in ``rtl/lib`` holds the FIFO, the skid buffer, the round-robin
arbiter, the reset synchronizer and the two RAM wrappers (single-port and
one-read one-write). Every RAM in the design sits behind one of those
wrappers. In simulation they are behavioral arrays, and in synthesis they map
to the platform's memory macros.

Block diagram::

              codec AXI4 slave                         APB4, irq
                    |                                      |
              +-----------+                          +-----------+
              | aperture  |------ tile bitmap ------>| job ctrl  |<-- faults
              +-----------+                          +-----------+
        tiles |   ^ beats   | tile requests
              v   |         v
     +------------+   +-----------+   index, alloc   +-----------+
     | compressor |   |  fetch    |<---------------->|   ring    |
     +------------+   | 32 trackers                  | 8 banks   |
        records |     | miss buffer --- quads --+    +-----------+
              v       +-----------+             |          | quads
     +--------------+    |   ^  dispatch        v          v
     | write engine |    |   |           +-------------------+
     +--------------+    |   +-----------| decompressor x 2  |
       |   ^ lines       | header beats  +-------------------+
       |   |             v
       |  +----------------+
       |  | header manager |
       |  +----------------+
       v                 |
     DRAM AXI4 master (writes from the write engine, reads from fetch)

Write path
----------

The aperture checks every write burst against the burst rules of the
interface document and converts the codec's beats into tile transfers of 16
samples each, eight per tile. P010 containers lose their low six bits here.
A burst that breaks a rule is answered with SLVERR, and every target tile it
touched is sent down the same path as a one-transfer invalidation, so
invalidations stay in order with the records of the same tile.

The compressor runs four row lanes. Each lane predicts, maps and Rice-codes
one sample per clock, so a tile takes 32 cycles in the lanes and the next tile
starts right behind it. An assembler joins the prefix and the four substreams
into 128-bit words, runs the CRC, and picks constant, compressed or raw. The
tile buffers in front of the lanes are deep enough that the lanes never wait
for the assembler.

The write engine keeps every record in its 16-record buffer until DRAM has
acknowledged it. It writes each record to the tile's 256-byte slot as one
burst, and retries once on an error response or a timeout. Only after the
OKAY does the header manager see the tile's new header. It collects headers
into lines of eight (one 16-byte beat) and hands complete lines back to the
write engine, so a header never reaches DRAM before its data.

Read path
---------

The fetch engine owns the DRAM read channel. It reads the header rows of each
window a row ahead of the prefetcher, and the header manager validates and
caches them. The prefetcher then walks each window in raster order. For each
tile it takes the header from the cache, allocates the record's sectors at the
head of the plane's ring region, marks the index entry in flight and issues
the read. Beats go into the ring as they arrive, through a two-word fill
queue in front of the banks, so the ring itself is the reorder buffer.

A codec read becomes one tile request per tile. The demand lookup pipeline
reads the tile index and classifies each request as a hit, a merge onto a fill
in flight, a concealment of a known fault or a miss. A miss goes to DRAM
through the 16-entry miss buffer and never needs ring space, so a full ring
cannot stall the read path. Requests leave the dispatch queue in order and go
to whichever decompressor is free. A request for the tile that a decompressor
has just been given shares that decode.

The lookup pipeline reads the index in its first cycle and places the request
in the dispatch queue in its fourth. Index writes leave the fetch engine from
a register, and the ring forwards the writes presented in the lookup's first
two cycles to the result. Both forwarding compares start from flops. The fetch
engine tells merged requests that a fill is done one cycle after its index
write, in the lookup's third and fourth cycles, which releases every request
that read the index before the write. The Murphi model of the pipeline
(``dv/formal/murphi/lookup_pipeline.m``) shows that without the release in the
fourth cycle a request can wait forever on a fill that has already ended.

A fill's index entry turns present only after the ring has written the
record's last word, so a hit never reads a word that is not yet in its bank.
The tracker marks the last beat of each fill, and the ring pulses
``rng_fch_fill_written`` once per last word, in fill order. The fill end waits
in the fetch engine's four-entry fill end queue until its pulse arrives, and
a fill that ended in a timeout carried no word into the ring, so it leaves as
soon as it reaches the head. The table gives the cycles for a fill whose last
beat the ring accepts in cycle F, with no load holding the word's bank. A load
in the way, or a word ahead of it in the fill queue, moves everything from
the bank write on by up to two cycles. Fill ends queued ahead of it leave one
per cycle, so they can move the index write by up to two cycles more.

======================================================  ===========
Event                                                   Cycle
======================================================  ===========
Last beat accepted by the ring, fill end queued         F
Last word written to its bank                           F+1
Written pulse, fill end leaves the queue                F+2
Index write presented on the port (W)                   F+3
Index RAM written, seen by reads from                   F+4
Fill done seen by the dispatch queue                    F+4
======================================================  ===========

A lookup that reads the index in W-1 or W finds the new entry through
forwarding, and a later one finds it in the RAM. An earlier lookup finds the
tile in flight and is released by the fill done, so a read of the tile around
its fill end is a hit or a merge and never a second DRAM read. A fault mark or
verify mark of the tile that arrives while its fill end is waiting, either in
the tracker's event register or in the fill end queue, also waits and is
written after it. The fill end queue and the index write register count as
fills in flight for retirement and for the unit's idle.

A mark that is written earlier, while the fill still waits for a tracker or
for its last beat, would be lost to the fill end as well, so the fill takes it
along. Every mark on the index write port is also copied into a register of
its own, and the prefetcher's read stage, each tracker and the event register
compare that copy with the tile of their fill. A match sets a flag that goes
with the fill into its fill end, which then writes the tile faulted with the
mark's cause. This is the case of a verify read that follows the decode of a
miss of the tile while the tile's prefetch fill is in flight.

A verify read can also end before the prefetcher has walked its tile, after a
miss of a tile ahead of the walk (in a full region, for example). Its index
write is no use then. It is dropped when the tile's row is not yet in its row
slot, and otherwise the ring reads the entry as empty until the walk reaches
it and writes the tile in flight over it. The prefetcher therefore holds such
marks itself, in four entries of tile and cause. It keeps the position of each
plane's last walk write, and because a plane is walked in raster order, a
verify mark of a tile after that position, in a row not below the tail row, is
taken in as soon as the verify unit offers it. When the walk writes a held
tile, the entry leaves and the mark goes into the read stage with the fill, so
the fill end writes the tile faulted as above. A held tile whose header was
not found is written faulted by the walk itself. Entries of rows that fall
below the tail row leave, because the walk never writes those rows again, and
a job start clears them all. A mark that finds all four entries in use is
dropped, and the next read of its tile after the walk decodes the record again
and starts another verify read. Reads of a held tile before the walk reaches
it are misses as before.

For example, take a luma region that has filled up with the walk at tile 3/5.
The codec reads tile 4/2, which misses, and the verify read of its record ends
while row 4 has no row slot. The mark is dropped at the index write port but
held by the prefetcher. Once rows retire and the walk writes tile 4/2 in
flight, its fill carries the mark, and every later read of the tile is
concealed with the mark's cause.

Each plane has its own window and its own ring region. A window advances
when the codec reads a row at or below the window's first row plus the job's
trailing count, and the rows above it retire in two steps. They stop hitting
at once, and the request whose lookup moved the window carries a retire
marker. The marker leaves the dispatch queue as its request enters it and
waits beside the queue, so the requests behind it are dispatched as usual.
Once every request queued ahead of the marker has been dispatched, we count
the loads still owed to the decompressors and wait for that many to end.
The rows are freed after that, when no fill is in flight to them. Requests
behind the marker looked up the index after the window moved, so they only
load rows inside the window, and no sector is reused while a load of it is
outstanding. Each plane has one marker in progress and one waiting. A newer
marker of the plane replaces the waiting one, because the window only moves
down and the newer marker covers the same rows and more.

A codec that stops reading for a run of intra rows comes back below its
windows, so no later read lands inside them. The ring therefore counts each
plane's demand reads below the window. A read inside the window clears the count,
reads above it leave the count alone, and the fourth read below moves the
window as if it had been inside, leaving the trailing count of rows above that
read. The skipped rows retire through the normal marker. The ring frees them at
one row per cycle, which takes hundreds of cycles after a long skip in a tall
frame, and dispatch goes on meanwhile. The prefetcher restarts at the new first
row and neither walks nor reads the headers of the rows in between.

To be exact, a window holds rows ``first`` to ``first + window_rows - 1`` of its
plane, cut off at the plane's last row, and ``first`` is 0 at job start. Each
tile request of a legal codec read counts as one read here. Requests update
their plane's window in the order of the AR handshakes, and in tile order
within a burst, each before it is looked up. A move sets ``first`` to the read
row minus the trailing count and clears the count of reads below. The luma
region holds ``luma_sectors`` sectors and the chroma region the other
``8192 - luma_sectors``.

These rules give DRAM traffic that does not depend on timing. A header row is
read at most once per job, never past the frame, never for a row that does not
enter the window during the job, and not after its row has left the window.
The prefetcher reads a tile's record at most once while its row is in the
window, never after the row has left, only when the header is valid, and with
exactly the sector count that the header gives. No record is read before a
header row or a miss header read has brought in its header. The prefetcher
fills the window in raster order from the first row, and the records it holds
for window rows never take more sectors than the region has. After a codec
pause of 2,000 cycles plus two cycles per beat of the window's header rows
and of the records that fit in the region, counted in raster order from the
first row, each of those records has therefore been read. A request that finds its tile neither present nor in flight is a miss,
inside the window too (a full region, or a row the prefetcher has not reached),
and it reads the record once more through the miss buffer, after a one-beat
miss header read when the header is not cached. A faulted tile and its verify
read are outside these rules.

The miss header read fetches the tile's 16-byte header line. A miss entry
whose lookup does not find the header joins a read of the same line that
another entry has already asked for, and reads the line itself only when no
such read exists. When the line's beat leaves the tracker, every entry that
waits on it takes its own header straight from the beat and checks it as the
header cache would, so no entry looks the line up again and none depends on
the header manager's four-line miss header buffer, which is still replaced in
turn. A lookup that is still in flight when the beat arrives keeps the beat
and uses it only if its own result comes back absent. A valid or faulted
result wins, because the header cache may have learned in the meantime that
the tile's header row read failed. For the same reason, a failed beat of a
header row read marks every entry of its line that has no header yet, and
such an entry fails with cause 8 when it takes the line beat. No miss lookup
goes out in the cycle the beat is written, because it would miss the line. A miss entry therefore reads its header line at most
once per tile it holds, and a line is never read while another read of it for
the miss buffer is out. As seen at the ports:

For each codec read that misses, the block reads that tile's miss header line
from DRAM at most once between the codec read's address handshake and the
tile's record read, unless that header read fails or times out.

A failed or timed-out line read fails every tile that waits on it, so those
tiles have no record read. The rule has one exception. A tile whose request
reaches the miss buffer only after its line has been read for another tile and
pushed out of the miss header buffer by four newer lines reads the line again.
If that earlier read came after the tile's own address handshake, the window
holds two reads of the line (one more for each such earlier read). This needs
the tile to wait for room in the dispatch queue or for a free miss entry for
longer than a DRAM read takes.

Decompressor
------------

A decompressor loads a record from the ring or the miss buffer four words per
cycle, checks the prefix against the header and the CRC over the sectors the
prefix implies, and hands each of its four parsers a starting bit. The load
and its checks are a module of their own (``bdn_decompressor_load``). A parser
takes one codeword pair per clock from a pre-aligned bit window. Both unary
parts of a pair come first, so one scan finds both quotients without knowing
the Rice parameter, and the pointer update never waits on reconstruction.
Reconstruction runs as a wavefront in which row ``r`` starts one cycle after
row ``r - 1``. The output buffer releases beats in raster order as soon as
their rows are complete.

Errors
------

Every fault is logged with the frame tag, plane, tile position and cause, and
raises the interrupt. A faulted tile reads back as the job's concealment
values, or with SLVERR on every beat when the job asks for it. The causes,
where they are found and the log format are listed in the interface
document.

The header manager checks every header beat as it arrives, window rows and
miss beats alike. It logs each tile in the frame whose header fails a check
of the tile format, a header of mode invalid included, whether the tile is
read or not. A header row read that fails logs every tile of its row in the
frame with cause 8 and marks the row, so every lookup of the row answers
faulted while the row stays in its slot. A failed miss header read does the
same for the eight tiles of its beat. The faults go into a table with one
word per tile row of the frame (768 words of 64 tiles), where each tile keeps
its first cause for the job and is logged once. A beat fetched again, through
the miss buffer or into a reused row slot, therefore adds no record, and
nothing that replaces a slot or a miss entry can lose one.

The header beat port has no ready, so the table is sized for the worst case
of every tile faulted while job control holds the fault port off for a whole
job, and it never stalls the beats. A faulted beat takes the table's port in
the cycle after it arrives. In the other cycles the lowest row that owes
records is read out, and its tiles leave one per cycle. With the fault port
ready, a record is offered 7 cycles after its beat when nothing else is owed.
Each record of another tile that leaves first adds a cycle, each row read out
first adds up to three more, and each faulted beat that arrives meanwhile
adds one. At most 49,151 records and 767 rows can come ahead of it.

A fault found on a ring tile also marks its index entry, so later reads
conceal it at once. The mark carries the tile's full row, and the fetch engine
drops it when the row slot holds another row by then, because the window may
have moved on while the tile was decoding.

A record that disagrees with its header is read once more from its slot with
the sector count that its prefix implies, and the CRC over that read decides
between a header fault (the read passes) and a length fault (it fails). The
decompressor conceals and marks the tile at once, logs nothing itself and
hands a verify request to the fetch engine. There the verify unit
(``bdn_fetch_verify``) queues up to four requests from both decompressors,
holds a decompressor off when the queue is full, and keeps one verify read
open at a time through the tracker pool. It then logs the cause and marks the
tile again with it. That mark follows the same rule as the others, because
the read ends 100 to 250 cycles after the decode, when the slot may hold a new
row. The fetch engine is not idle while a verify request or read is pending,
so a job does not complete and an abort does not end before every verify
record is out.

During an abort, a fill or miss read that has not yet reached a tracker is
dropped, a miss entry that still needs a read or a lookup fails, and the
requests waiting on either are concealed with SLVERR. The drain therefore
waits only for reads already issued. The tracker pool takes no request from
the cycle of the ``CTRL.abort`` access on, and the prefetcher, the miss buffer
and the verify unit see the abort from the next cycle. Job control's decode
of the APB write therefore drives only the pool's acceptance and the write
engine's pick stage, not the units.

Trackers and generations
------------------------

Every DRAM read carries its tracker number and a generation bit as its ID. A
read ends exactly once, with its last beat or with a timeout. A timed-out
tracker flips its generation and stays out of use until its late data has
arrived or one more timeout period has passed, and data of a stale generation
is dropped and counted.

A tracker's timer is loaded with the read timeout at the AR handshake and
counts down in every cycle with RREADY high until the read's last beat is
taken at the port, so it measures DRAM's time only. We lower RREADY only when
the response skid is full, and that happens while the single event register
waits for the ring's fill port or for the tracker's four-entry fault queue.
The clearest case is job start. The fault log takes no records during the
768-cycle clear of its once-per-tile filter, but the prefetcher already reads
header rows and fills. Five failed fills in that time fill the fault queue
and hold the event register, and a free-running timer would then expire
reads that DRAM had answered in time. The quarantine after a timeout counts
the same cycles. A last beat that waits in the skid or in the event register
has already passed the port, so its read can no longer expire.

We do not hold the prefetcher during the clear. Codec reads are held then
anyway, and the header rows and fills that the prefetcher issues are ready
when they start. Failed fills only hold the read channel until the log takes
records again.

The Murphi model of the read protocol
(``dv/formal/murphi/read_protocol.m``) checks that with this rule a present
ring entry always holds its own tile of the current job, that a merge or a
miss only ever waits on a read in flight, and that no wrong data is returned
as good. It models the record CRC and the header frame tag as an exact check
of the tile and job a response belongs to. A response that reaches the wrong
read after two generation flips is therefore caught as a fault, not returned
as data. The model runs two tiles, one tracker, three responses in flight and
a cycle of three jobs, and it leaves out sector allocation, the miss buffer's
sharing and abort. It also holds the retirement rule: demand reads go on while
row 0 waits to retire, a hit or merge reads the ring when it is dispatched,
and row 0 is only emptied once the requests queued ahead of its marker have
been served. A retired row read as good data would break the model's data
check.

Verification
============

The block is checked against one reference model, the Python and NumPy model
in ``dv/model``. It was written from the format document and the interface
document by people who had not read the RTL, and where the two disagree the
documents decide which one is fixed. Test frames are made at test time from
ffmpeg's lavfi sources (``testsrc2``, ``mandelbrot``, ``smptebars`` and
``zoneplate``, and ``testsrc2`` under ffmpeg's seeded noise filter for
records that are nearly all raw), so no frame data is kept in the repository.

Testbenches
-----------

The top-level testbench in ``dv/tb`` drives ``bdn_fbc`` through its ports only.
Its codec model writes whole-tile bursts and reads the reference frame with a
motion-search pattern. Burst gaps come from a Markov-modulated ON-OFF source
whose gap lengths are drawn from alias tables built by Walker's method, as in
the traffic source of the reference *ATM layer performance measurement by FPGA
prototyping*. The DRAM model answers after 100 to 250 cycles, reorders
responses across IDs and interleaves read data. It checks that a valid header
lands only after an OKAY of its own tile's record write in the same job, and
that the second record write of a tile waits for the first one's response. A
collector stamps every codec transaction with a sequence number, a departure
time and a CRC-32 of its expected data, and checks order, loss, duplication,
data and latency on arrival. It reports the one-point delay variation of tile arrivals as that
reference defines it (section 2.3.2.1).

The compressor and the decompressor have testbenches of their own, driven by
vector files from the model. The verify read unit has a small testbench of its
own (``dv/unit/verify``) with the tracker pool and a DRAM model, and it
computes the expected CRC one bit at a time as the format document gives it.
The other units have smoke benches that were written with their RTL. They catch
local faults early, but their expected values come from models in the bench, so
the top-level tests are what stands for those units. The once-per-tile fault
filter is checked at the top level through the fault log and ``FAULT_COUNT``
(``fault_backlog``, ``counters`` and the campaign), and in the aperture and job
control bench against a model of the filter that the bench keeps itself. The
bandwidth and tile counters are read at every job end of the top-level tests
and checked as described below.

Every handshake, FIFO and invariant that the designers named has a concurrent
assertion in a bound checker module in ``rtl/check``, and the testbench binds
its own protocol checkers to both AXI ports and the APB port. Assertions stay
on in every run, and any assertion failure fails the test.

Tests
-----

The tests that CI runs are listed in ``dv/tests/ci_tests.txt`` and run by
``make test``. ``make perf`` runs the 1920x1088 measurement.

==========================  =========================================================
Test                        What it checks
==========================  =========================================================
``smoke_nv12``              An 8-bit frame is written and its DRAM image compared
                            with the model's, then read back as the next job's
                            reference and compared tile by tile
``smoke_p010``              The same at 10 bits
``readback_hits``           Reads that hit in the ring, merge onto fills and miss
                            outside the window, with windows advancing in both
                            planes. Six reads per job are taken 32 to 96 cycles
                            before the last beat of their tile's fill, and
                            ``TILES_MERGED`` must grow by at least six
``fill_end_reads``          Whole-tile reads taken from 4 cycles before to 12 cycles
                            after the last beat of their tile's prefetch fill, one
                            offset per tile, at 8 and 10 bits. No tile's record may
                            be read a second time
``wrap``                    Regions of 64 sectors, so records straddle each region's
                            end
``jobs_back_to_back``       Five jobs through the shadow with format changes from 8
                            to 10 bits and back
``latency``                 First-beat latency of isolated ring hits, and under
                            full-rate writes
``frame_end``               An AR and an AW in the first cycle after the last write
                            response of a frame with no job armed
``reset_traffic``           Reset with reads, writes and fills outstanding, then an
                            AR, an AW and an APB access in the first cycle after it
``fault_causes_nv12``       Every reference-side cause at 8 bits on luma and chroma
                            (CRC, length, header parity, reserved bits, mode and
                            sector count, mode invalid, frame tag, fill read error
                            and timeout, header row read error and timeout), with
                            concealment and then with SLVERR
``fault_causes_p010``       The same at 10 bits
``fault_misses``            Misses below the windows whose record read fails or
                            times out, and a failed miss header read, at 8 bits with
                            concealment and at 10 bits with SLVERR
``write_faults_p010``       Record writes at 10 bits that time out and recover, fail
                            twice or time out twice, and a failed header line write,
                            then the frame read back with SLVERR
``verify_read``             Headers with two flipped bits that keep their parity
                            (header cause) and prefixes with flipped length bits
                            (length cause), at both depths
``verify_window``           A verify read that ends after its tile's row has left a
                            32-row chroma window
``fault_backlog``           Three failed header rows and repeated misses of a
                            failing tile with the fault log read only at the end,
                            so that records and overflows count each tile once
``timeout_stall``           Six fills that fail at job start, while the fault log's
                            filter is cleared, at a read timeout of 400. The failed
                            fills hold RREADY low, and no other read may time out
``timeout_long``            The same at a read timeout of 2000
``timeout_short``           The same frame at a read timeout of 400 with no DRAM
                            fault
``timeout_rready``          The codec's RREADY at 15 percent, a read timeout of 400
                            and no DRAM fault, at 8 and 10 bits
``abort_reads``             Abort with 32 DRAM reads outstanding and a write retry
                            pending, then a job that runs to the end
``abort_switch``            Abort while a job drains with the next one armed
``abort_timeouts``          Abort with fills, misses and header row reads whose
                            responses come just before and just after the timeout
``stale_response``          A read response sent twice, the copy arriving after the
                            tracker was given a new tile and before its read was
                            accepted, or later while the tracker is idle
``registers``               Reset values, refused accesses, byte strobes, reads that
                            break each burst rule, the shadow against the active
                            copy, and an AW and an AR in the first cycle after the
                            last write response of a frame with a shadow armed
``counters``                Interrupt handling as firmware does it, then
                            ``FAULT_COUNT`` and the counter registers against the
                            logged records and the DRAM traffic
``region_full``             A luma region that holds two rows of the window while
                            chroma prefetches its whole window
``miss_run``                Reads outside the windows only, with runs of three reads
                            below them that must not move them
``advance_queue``           Window advances with reads queued behind them
``miss_burst``              Bursts of 32 tiles of rows the windows have left, so that
                            every tile misses and the miss buffer fills
``intra_skip``              A skip far down a 64x2048 frame, then ring hits again,
                            with their first-beat latency
``pause_header_row``        A read that moves the chroma window onto row 5 followed
                            by a codec pause, in which the row's header row and the
                            window's fills must be read, at both depths and with
                            failing header rows
``late_write_reuse``        Record write responses held for four and six write
                            timeouts, after the write's retry and inside the eight
                            within which DRAM answers, with OKAY, with SLVERR and
                            across a job switch, which must be ignored
``parity_cross``            Accesses of the other parity while the frame is written,
                            and right after it with the next job armed at the same
                            parity, all refused with no fault record
``shadow_rewrite``          The shadow rewritten while armed behind a running job
``fault_log_race``          A fault log drained by the handler while 384 records
                            stream in, with every tile read or counted as lost
``abort_verify``            Abort while verify reads are queued, which must not be
                            issued and whose tiles log the length cause
``fault_once_irq``          A corrupt tile read below the window, its interrupt
                            serviced, then read again below the window, filled
                            with SLVERR once the window reaches it and read inside
                            it, none of which may log, count or raise the
                            interrupt, while a fault of another tile does
``verify_fill``             Corrupt tiles read as misses while their header row
                            read is held, and verified while their prefetch fill
                            is held. Later reads after the fill's end must be
                            concealed at lookup with no second verify read, and
                            each tile logs one record
``verify_ahead``            Corrupt tiles read as misses while their header row
                            read is held, so that the miss and its verify read
                            end before the prefetch walk reaches the tile. Reads
                            after the walk has filled the tile must be concealed
                            at lookup with no second verify read
``miss_lines``              Single-tile misses back to back on distinct header
                            lines far below the windows and on rows the luma
                            window has left, with DRAM latency 200 to 250, the
                            miss header responses of twelve misses arriving
                            together at 8 bits and slow first fills holding
                            every tracker at 10 bits
``apb_after_reset``         An APB write set up at the first, second and third
                            rising edge after reset, each in a reset of its own,
                            with a codec write and read at the same edge
``retire_both_planes``      Window moves of both planes within a few reads while a
                            fill to the retiring rows of each plane is held back,
                            then skips of both planes down a 64x2048 frame followed
                            by moves of both while the skipped rows are freed
``reject_fault_backlog``    Back-to-back rejected single-tile writes while six
                            failed header rows stream 384 records into a fault
                            log that is not serviced
``ecc_saturate``            One bit flipped in every ring word, then the whole
                            reference read once with isolated reads, and twice
                            at full rate on five-sector records, with
                            ``ECC_CORRECTED`` against the words loaded
``ecc_paced_reads``         One bit flipped in every ring word, then the 8-bit
                            reference read once as single-tile reads one every
                            eight cycles, which loads 1.25 corrected words per
                            cycle, with ``ECC_CORRECTED`` against the words loaded
``raw_mode_flip``           Raw tiles whose two header mode bits are flipped to
                            compressed with parity kept, read as misses and from
                            the ring at 8 and 10 bits, with concealment and with
                            SLVERR. Each must log cause 3 and be concealed on
                            every beat
``write_timeout_change``    A job with a write timeout of 500 whose first record
                            writes are answered 3,960 cycles after their address,
                            then a job with a timeout of 100. No write may go out
                            on an ID that still owes a write of its job's bound,
                            and no header may land before its data's OKAY
``write_timeout_drop``      The same with the first job's first record writes
                            never answered
``abort_retry_wait``        A record write answered with SLVERR while AWREADY is
                            rare, and ``CTRL.abort`` two cycles later. The retry
                            must not be presented, the tile gets a recovered and
                            an unrecovered cause 9 record and an invalid header
``abort_retry_presented``   ``CTRL.abort`` while DRAM holds AWREADY low for the
                            retry of a record write that got SLVERR. The retry
                            must go out with its tile's record once AWREADY
                            rises, and its OKAY, SLVERR or missing answer decides
                            the tile's records and header as usual.
                            ``abort_done`` must wait for that answer or timeout
``abort_sweep``             ``CTRL.abort`` at every offset from 2 to 40 cycles after
                            ``CTRL.arm`` while the first header row reads go out,
                            DRAM answering reads after 300 cycles, each followed
                            by a job armed at ``abort_done`` that must complete
``arm_first_cycle``         A one-tile write and a one-tile read presented in the
                            cycle after ``CTRL.arm``, and arms landing one cycle
                            before, in and after the cycle of a job's completion
                            with the next frame's accesses held
``abort_takeover``          ``CTRL.abort`` at every offset from 2 cycles before to 4
                            cycles after the completion of a job that has the next
                            job armed behind it and the next frame's first write
                            and read held, with a record read past its timeout
                            still open at DRAM. The held accesses get SLVERR, the
                            job counts only when the abort comes after its
                            completion, and a job armed at ``abort_done`` must
                            complete
``abort_armed``             A job aborted in mid-frame with the next job armed
                            behind it, one aborted with ``CTRL.arm`` written
                            while ``STATUS.aborting`` is set, and one aborted by
                            a ``CTRL`` write of 3 (arm and abort at once).
                            ``STATUS.armed`` must read clear from the first read
                            after the abort up to ``abort_done``, the dropped
                            job must not start, and it must complete once armed
                            again
``perf_p010``               A 1920x1088 P010 frame with DRAM latency 100 to 250
``perf_nv12``               The same at 8 bits, read back in bursts of 32 tiles
``campaign_ci``             300 injected faults over full jobs (corrupt records and
                            headers, error, dropped and late responses, ring
                            double-bit errors), checked for tile, cause,
                            concealment and unaffected data
``detection_ci``            1,000 random corruptions of 4 to 16 record bits
==========================  =========================================================

After every top-level run, the DRAM read trace and the counters read at each
job end are checked against the tiering model in ``dv/model``: the windows that
the codec's reads give, the header rows and records that may be read while a
row is in its window, the region's sectors, and the counter values or bounds
that do not depend on timing. The check allows 64 cycles between the AR
handshake of a read that moves a window and the last prefetch read that the
move may still let through, and 8 cycles between an access and its count.

A window moves at the lookup of a request, and the trace only holds the codec
AR handshakes and the first beat of each codec read. The lookup comes before
the read's data, so a row leaves its window no earlier than the AR of the read
that moves it and no later than the first beat of the codec read after it. A
header row read and the first record read of a tile are checked against the
later of the two, because the fetch engine may still read a header row or
fill a tile of a row that the lookups have not yet moved past. A read of the
tile after that fill needs a request of its own. The region and the ring-hit
latency take the earlier bound, so a row counts as gone from its window as
soon as the check can no longer be sure it is there.

A record whose prefix disagrees with a valid header is read once more with
the sector count that the prefix implies. The check takes a record read of
that length as a verify read, allows one per request of the tile after the
request, and adds it to the bounds of ``RECORD_READS`` and ``SECTORS_READ``.
A case can set a lower limit per tile and job (``verify_limit``), which
``verify_fill`` and ``verify_ahead`` set to one.

A request whose tile lies outside its window after its own window update is
a miss. The check takes the first record read of the tile with the header's
length after the request's AR as the miss's record read, and it allows the
tile's header line to be read once in between, plus once for every other
request of the same line that waits at the same time, because the fetch engine
reads the line once per missed request. A header read that the next read of
the line follows by a whole read timeout or more may have timed out and is not
counted. Tiles that the case faults are left out. For each job the check also
notes how many misses waited at once and on how many distinct header lines.
Only a request of a tile that can be faulted is concealed at lookup, so the
bound of ``TILES_FAULTED`` counts the requests of tiles with an invalid header,
of rows and header lines whose header read fails, of tiles whose record the
model faults and of the tiles that other injected faults hit.

A job with no end in the trace that is followed by another arm was aborted.
Its DRAM accesses all end before the next arm and belong to it. It is not
checked on its own, because it has no end and no counter snapshot, so its tile
requests widen the upper bounds of the next job's counter additions. A job in
the case that was armed in the shadow and never started was dropped by the
abort.

The check also asks that the window is filled after a long pause of the codec.
Each read holds one of the 32 trackers for at least the case's longest DRAM
latency, so a pause only counts when it also covers the reads at that rate. A
case can name the requests after which it pauses, and the check then fails when
such a pause is too short to count, or when the header rows of the filled rows
were not read within it.

``make campaign`` runs the full campaign of 5,000 faults and the detection
measurement over 10,000 trials. The testbench document describes the fault
kinds and checks.

Unit runs are listed by their benches' ``run.sh`` scripts in ``dv/unit``.

Coverage
--------

``make coverage`` builds every unit bench and the top-level testbench with
Verilator's line and user coverage, runs the CI tests in those builds and
merges the data of every run. It reports lines and branches separately, per
file, per unit and in total, over ``rtl/units`` and ``rtl/lib``. A branch is
one arm of an ``if`` or ``?:`` or one case item, counted once over all
instances of its module. Both totals must reach 90%. The report lists the
largest unhit areas and the unhit branch arms of each file, so that a gap can
be traced to its RTL.
``bash dv/scripts/coverage.sh report`` merges the data of the last run
again without running the tests, for example after an exclusion is added.

Code that no stimulus can reach is excluded in ``dv/coverage/exclusions.txt``,
one entry per line with its reason, and the report prints every exclusion with
its reason and the number of points it removed. An entry that matches no
point fails the run, so an entry that has drifted after an RTL edit is found
at once. The run also fails when a test fails, when a run leaves no data file
(a crash or a watchdog), when a line of the data cannot be parsed and when a
file with procedural code has no data at all.

The cover points of the test plan are ``cover property`` statements in
``dv/tb/checkers``, except three that sit in bound checkers in ``rtl/check``:
``c_write_fault_wait`` in the aperture's, ``c_corrected_backlog`` in the
ring's and ``c_mark_held_walk`` in the fetch engine's. ``bdn_tb_cover`` is
bound into ``bdn_fbc`` and ``bdn_tb_cover_write`` into each write tracker,
and both take their signals from inside the units by hierarchical reference.
``bdn_tb_cover_codec`` is bound into the compressor, in the top-level
testbench and in the compressor bench, because the record sizes at the raw
size come from the directed tiles of that bench.
``bdn_tb_cover_fill_end`` counts an event of the testbench itself, the reads
that it times against a fill's last beat. ``c_write_fault_wait`` is counted in
the top-level testbench and in the aperture bench, and only the bench reaches
it, because at the top level an aperture record never waits long enough for
the next rejected burst. A point bound into several instances counts the hits
of all of them. The run fails when a cover point has no hit or does not reach
the data, and names the point. The report gives the hits of each point and the
runs that hit it. Every point except ``c_reset_traffic`` counts only while the
reset is released, because the flops start from random values.

Each of the twelve fault causes has its own point, counted when a record of
that cause enters the fault log (``c_cause_crc``, ``c_cause_length``,
``c_cause_header``, ``c_cause_header_tag``, ``c_cause_ecc``,
``c_cause_read_timeout``, ``c_cause_read_error``, ``c_cause_header_read``,
``c_cause_write_error``, ``c_cause_write_timeout``, ``c_cause_header_write``
and ``c_cause_partial_write``). ``fault_causes_nv12`` hits causes 1 to 4 and
6 to 8, ``campaign_ci`` cause 5, ``write_faults_p010`` causes 9 to 11 and
``rejected_burst`` cause 12. The other points are:

===========================  ============================================  =================================
Cover point                  What it shows                                 Hit by
===========================  ============================================  =================================
``c_size_at_raw_8``          An 8-bit tile whose coded size is exactly     compressor bench, ``directed_s2``
                             the raw size of 1,088 bits, so it is stored
                             raw
``c_size_under_raw_8``       An 8-bit tile one bit under the raw size,     compressor bench, ``directed_s2``
                             which stays compressed
``c_size_at_raw_10``         The same at 10 bits, 1,344 bits               compressor bench, ``directed_s2``
``c_size_under_raw_10``      One bit under the raw size at 10 bits         compressor bench, ``directed_s2``
``c_escape_full_chroma_10``  An escape of the largest mapped residual      compressor bench, ``directed_s2``
                             (1023) in interleaved chroma at 10 bits
``c_straddle_luma``          A fill whose record runs past the end of the  ``wrap``
                             luma region and goes on at its base
``c_straddle_chroma``        The same in the chroma region                 ``wrap``
``c_merge``                  A codec read of a tile whose prefetch fill    ``wrap``
                             is in flight
``c_fill_end_read``          A codec read of a tile taken 0 to 8 cycles    ``fill_end_reads``
                             after the last beat of the tile's prefetch
                             fill
``c_abort_reads_retry``      An abort while all 32 trackers are busy and   ``abort_reads``
                             a record write retry is pending
``c_conceal``                A faulted tile dispatched as concealment      ``fault_causes_nv12``
                             with OKAY
``c_conceal_slverr``         A faulted tile dispatched as concealment      ``fault_causes_nv12``
                             with SLVERR
``c_verify_header``          A verify read whose CRC matches, so the       ``verify_read``
                             header was wrong
``c_verify_length``          A verify read whose CRC does not match, so    ``verify_read``
                             the record was wrong
``c_verify_failed``          A verify read that gets an error response or  ``campaign_ci``
                             times out
``c_retry_recovered``        A record or header line write whose second    ``late_write_response``
                             attempt gets OKAY
``c_retry_failed``           A write whose second attempt fails too        ``write_faults_p010``
``c_header_invalidated``     An invalid header passed to the header        ``rejected_burst``
                             manager, for a failed write or a rejected
                             tile
``c_stale_dropped``          A read response with no open read, dropped    ``stale_response``
                             and counted in ``STALE_COUNT``
``c_miss_buffer_full``       A miss that finds all 16 miss buffer entries  ``miss_burst``
                             in use and waits
``c_trackers_busy``          All 32 trackers busy                          ``abort_reads``
``c_region_full_luma``       A fill that waits because the luma region is  ``wrap``
                             full
``c_region_full_chroma``     A fill that waits because the chroma region   ``wrap``
                             is full
``c_window_skip``            A run of reads below a window that makes it   ``intra_skip``
                             skip forward
``c_marker_replaced``        A retire marker that replaces the waiting     ``wrap``
                             marker of its plane
``c_job_switch_reads``       A job start while reads of the job before     ``job_switch_late``
                             are still open at DRAM
``c_reset_traffic``          A reset with traffic in the block in the two  ``reset_traffic``
                             cycles before it
``c_fault_log_full``         A fault record dropped and counted because    ``fault_backlog``
                             the log is full
``c_write_fault_wait``       A codec write burst held in setup because     aperture bench
                             the aperture's fault queue is full, counted   (``fault_port_wait_case``)
                             once per burst
``c_corrected_backlog``      Corrected ring words 1,023 ahead of a drain   ``ecc_paced_reads``
                             of one per cycle, where a 10-bit backlog
                             drained that way would saturate
``c_mark_held_walk``         A walk write of a tile whose verify mark      fetch bench (``ahead_row_*``,
                             came before the walk reached it               ``ahead_col_*``)
===========================  ============================================  =================================

Cases planned and not yet built
-------------------------------

The following cases have a rule in the documents but no test or proof yet:

* The round trip through the whole compressor and decompressor with more
  than one tile or with holds to its full depth, and an unbounded proof of it.
* The wrap of the 32-bit counter registers, which needs more than 2^32 events
  and so is out of reach of a top-level simulation.

Formal
------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``. ``make model``
runs the two Murphi models of the read protocol and the lookup pipeline. Their
results are in the README.

The codec lanes and the lane parser take the tile width, the sample depths,
the Rice constants and their word widths as parameters, and the defaults give
the block. The round-trip harness in ``dv/formal/codec_roundtrip`` builds them
at a 4x2 tile with these values:

==========================  ==================
Parameter                   Proof value
==========================  ==================
Columns, rows               4, 2
Sample depths               3 and 4 bits
Escape length               4
Start value of ``k``        1 at both depths
Largest ``k``               ``d - 1``
Lane buffer word            16 bits
Parser word, window         32, 16 bits
==========================  ==================

The proof is split into steps that the solver takes one at a time, because
it assumes an assertion once it has passed: the lane's length is the sum of
its pair codes, the record holds the codes back to back, each parser stands on
the start of each code with the lane's ``k``, each residual out of a parser is
the compressor's residual, and each reconstructed pair is the input pair.

The compressor and the decompressor take the same parameters, together with
the tile's rows, the samples of an input transfer and the samples of an output
beat at each depth, and again the defaults give the block. Their defaults are
checked against the units as they stood before the parameters were added with
Yosys's equivalence passes (``dv/formal/codec_roundtrip/equiv.sh``, which
takes the earlier revision as its argument). The same script showed the
decompressor equivalent to its revision before the record load moved into
``bdn_decompressor_load``, with ``EQUIV_STRIP=u_load`` so that the moved flops
keep their names after flattening. A record of the small tile keeps
the block's layout: a 64-bit prefix with the CRC in bits 63 to 48 and a length
field per row, 128-bit words and 256-bit sectors, so every record of a 4x2
tile is one sector long.

The harness ``bdn_codec_units_formal`` in the same folder runs symbolic tiles
through ``bdn_compressor`` and ``bdn_decompressor`` built at 4x2, with the
depths and Rice constants of the table above. The harness plays the aperture,
the write engine, the fetch engine and the ring or the miss buffer, chosen per
tile. It keeps each record and header that the compressor writes, dispatches
the tile with that header once its record is written, and loads the record
words as one quad. The tile's position in the frame (and so its plane), the
frame tag and the depth are symbolic as well. The record's mode is the compressor's own choice,
so compressed, raw and constant records all occur, and so does the raw
fallback when the coded size reaches the raw size.

==========================  ====================================
Harness parameter           Proof value
==========================  ====================================
Samples per input transfer  2
Samples per output beat     4 at 3 bits, 2 at 4 bits
Lane buffer                 Two 128-bit words per tile
Record word, parser window  128, 64 bits
==========================  ====================================

It asserts that every output beat carries the input samples in raster order,
that the header is valid (even parity, reserved bits zero, the job's tag, a
mode that is not invalid and one sector), and that the decompressor raises no
fault record, no ring mark and no verify request. Every tile must also be
decoded by a given cycle.

==============  ===================================  =====  ==========
Task            Tiles and holds                      Depth  Decoded by
==============  ===================================  =====  ==========
``units``       One tile from reset                  43     cycle 42
``units_hold``  One tile, up to 4 cycles of holds    30     cycle 46
``units_two``   Two tiles back to back               36     cycle 52
==============  ===================================  =====  ==========

The cycle in the last column is the latest at which the harness accepts the
last beat of the last tile, and it was found by simulating the harness with
random tiles. A depth one step past it takes in the whole encode and decode,
and of the bounded runs only ``units`` goes that far. The other two stop at
the depth that ``abc bmc3`` passes in about 20 minutes, so they hold for the
first 30 and 36 cycles after reset only and never reach the decode deadline. From
step 27 on, each step took several times as long as the one before it (in a
trial run with holds, step 27 took 5 minutes and step 28 another 13), and
runs of the same task differed by up to a factor of two. Leaving the upper
two sample bits at zero, or dropping the intermediate step assertions, did
not change that much in trial runs.

In ``units_hold`` the input, the write engine's ready, the record load and the
output ready may each pause at will, 4 cycles at most in all. In
``units_two`` the second tile enters the compressor right behind the first,
so it is in the lanes while the first is in the assembler, and its record is
dispatched while the first tile's beats are still leaving. The cut run takes
in only the first 36 cycles of this.

These tasks run on ``abc bmc3``, which went much further in the same time
than ``smtbmc`` with Bitwuzla. The netlist is lowered to gates first and every
undefined bit left in it (an out-of-range read, for example) is made a free
input, so the proof also holds for any value those bits take.

The cover task ``units_cover`` shows that the harness really reaches its
decode, so the bounded runs are not vacuous. It has six cover statements: a
decoded tile, a decoded compressed tile in chroma and one in luma at 4 bits, a
raw tile, and a constant tile in each plane. The solver (smtbmc with yices)
looks for them at step 42 only (``skip 42`` at depth 43). The decoded flag and
the tile's mode, plane and depth never change once set, so a cover met at
step 42 stands for a tile that was decoded by then. We skip the earlier steps
because a search from step 0 must first prove each of them unreachable, and
such a run had met no cover statement through step 34 after 50 minutes.
smtbmc also checks every assertion of the harness along each cover trace, so
each trace is a decode that passes all of the round-trip checks.

The task met all six cover statements at step 42 in 485 s of processor time
(548 s wall time on a loaded machine). In its traces the raw and constant
tiles were decoded at step 37, the compressed 3-bit tiles at step 41 and the
compressed 4-bit tile at step 42, which are the cycles that simulation of the
harness gives for these modes, and both the ring and the miss buffer delivered
a record. The same task with Bitwuzla met its first cover statement in about
2 minutes but then spent more than 9 minutes writing the trace and was
stopped, so the task uses yices.

Besides the steps of the lanes' proof, this harness asserts that each
record's CRC field is the CRC of its words, that the decompressor's record
slots hold the record words, and that its output buffer holds the
reconstructed samples.

The same properties run in every unit run as concurrent assertions. The
compressor's checker decodes every record from the rules of
``doc/format.rst``, with a decoder of its own, and compares the result with
the tile that went in (``assert_round_trip``). It also makes the
decompressor's record checks on every record from the format rules: the
prefix against the header, the CRC over the sectors with the CRC field read as
zero, and zeros from the record's end to its last sector's end
(``assert_record_checks``). The decompressor's checker redoes the prefix and
CRC checks on each record as it is loaded, and fails when a CRC fault or a
verify request is raised for a record that passes them
(``assert_crc_fault_cause``, ``assert_verify_cause``). The record load has a
checker of its own, which asserts that the quads of a load arrive in order and
inside the record slot, that the last quad ends the words of the header's
sector count, that a slot is not loaded again before its check decision, and
that a verify request carries a length fault and a sector count that a record
can have. The decompressor's checker also times one tile
at a time from the take of its row 0, or from the last cycle in
which a record load or the output held the unit, to the last pair of its last
row, and fails past 28 cycles.

The tile time harness in ``dv/formal/decompressor_bound`` builds the lane
parsers, the residual queues and the reconstruction lanes of the RTL, and
steers them with its own copy of the tile issue and wavefront control of
``bdn_decompressor``. The record bits, the sample depth and the times at which
tiles are issued are free, at most two tiles wait per row, and rows 1 and up
get a tile one cycle after row 0. While a record load runs, every parser may
wait for record words in any cycle, and lane 0 may be held at the start of any
tile as if the output slot were still in use. The harness times one tile,
chosen freely, from the take of its row 0 or from the last hold to the last
pair of its last row, as the checker does. Holds may last any number of
cycles, because the count restarts at each of them, so the proofs need no
fairness assumption on the load or the output.

The proofs close by k-induction. The harness keeps its own count of the tiles
that each row has taken and its lane has not yet finished, and asserts these
invariants:

=======================  ======================================================
Invariant                Meaning
=======================  ======================================================
Pairs in place           Open tiles times the pairs of a row equal the unparsed
                         pairs, the pair in the parser's second stage, the
                         queued pairs and the pairs that the lane has rebuilt
Idle parser              A parser without a tile stands at pair 0
Queue depth              A residual queue holds at most 7 pairs
Wavefront                Lane ``r`` stands one pair behind lane ``r - 1`` while
                         ``wave_q[r]`` is set, and level with it otherwise
Rows                     Open plus waiting tiles are equal in adjacent rows,
                         apart from the tile issued to row 1 in the last cycle
                         and a tile that lane ``r - 1`` has finished ahead of
                         lane ``r``
Waiting tiles            At most two per row, the tile issued in the last cycle
                         included
Tracked tile             Open, with fewer tiles ahead of it than are open
Rows in step             Without holds only: row ``r`` parses what row 0 parsed
                         one cycle before, and lane ``r`` rebuilds a pair
                         ``r + 2`` cycles after row 0 parsed it
=======================  ======================================================

No invariant ties the count to the work that is left. The induction depth is
the bound plus 2 instead, so every window that ends past the bound reaches back
to the take or the hold at which the count restarted, and from there the
solver has to find a run from any state that meets the invariants. With the
bound one lower, every proof below fails its induction step. Every proof runs
smtbmc with yices, and the times are for one solver process on the CI machine:

======  ===============  =====  ======  ======  =========================
Tile    Holds            Bound  Depth   Time    Bound reached
======  ===============  =====  ======  ======  =========================
4x2     none             4      6       3 s     cover, step 7
4x2     load, output     10     12      5 s     cover, step 21
32x4    none             20     22      9 s     cover, step 23
32x4    load, output     28     30      45 s    bounded run, step 47
======  ===============  =====  ======  ======  =========================

The sample depth is a free input, so each proof holds at 8 and at 10 bits. The
smtbmc cover does not reach the 32x4 bound with holds in reasonable time, so it
was reached once with abc bmc3 and the bound set to 27, which fails at step
47. That run is not part of ``make formal``. In it the timed tile is taken in
the last cycle of a load, while lane 3 still has 11 pairs of the tile ahead to
rebuild and its parser was held with one pair queued. Without holds the rows
run in step, so the bound is the time that the tile's own 16 pairs take
through the parser stages and the wavefront.

Without holds the harness never runs a record load, while the decompressor
loads every tile's record before it parses it, and that load holds the unit.
The checker therefore has one limit, from the take or the last hold, which is
the 32x4 bound with holds, 28 cycles.

The harness in ``dv/formal/decompressor_unit`` runs ``bdn_decompressor``
itself, built at 4x2 with the depths and Rice constants of the round trip, so
the tile issue, the wavefront, the output queue and the record load are the
RTL's own. Dispatches, record words and the ready inputs of the fault, verify
and output ports are free, under the handshake rules of the interface. A
dispatch that waits for ready stays as it is. A decoded dispatch carries 1 to
6 sectors, and its quads come in order on the port of its source, as many as
its sectors fill, each in any cycle the source likes. Record words, ECC flags,
header fields, the source and the job are free otherwise, so records may be
corrupt and faults, marks and verify requests occur.

The harness times one dispatch, chosen freely, from its handshake to the last
beat of its tile, after the beats of the tiles ahead of it in the output. A
cycle in which a load waits for its next quad, or in which the output holds a
beat, raises the limit by one, so a hold of any length is allowed. It asserts
that at most 30 cycles pass, plus the holds:

==========  =====  =====  ==============  ====================================
Task        Bound  Depth  Engine          Result
==========  =====  =====  ==============  ====================================
``bound``   30     40     ``abc bmc3``    Passes in 21 minutes
``cover``   12     24     smtbmc, yices   A tile of 12 cycles at step 16
==========  =====  =====  ==============  ====================================

This is a bounded proof, from reset, and not the full proof that the tile
issue harness above gives its copy of the control. ``abc pdr`` on the same
harness had reached frame 33 after 20 minutes without closing, because it
kept timing out on the bound, and k-induction needs invariants over the
unit's slot and load state that this harness does not yet state. The cover
task shows that the harness does time tiles to their last beat. A bounded run
with the bound set to 10 fails at step 13, and one with the bound set to 20
showed no failure in 26 steps before it was stopped, so the bound of 30 is
not known to be tight.

The decompressor's checker times one dispatch at a time the same way and
fails past 96 cycles plus the holds (``DISPATCH_CYCLES_MAX``). That limit is
for the 32x4 tile and is not proved. The longest time seen in the unit bench
was 65 cycles, in its 10-bit reset test.

The read-end harness in ``dv/formal/fetch_tracker`` drives the tracker pool
(``bdn_fetch_tracker``) through its prefetch, miss and verify request ports
and a DRAM read channel whose inputs are free in every cycle. The ring fill
port and the fault queue may hold the pool at will. The module takes the
number of trackers as a parameter, 32 by default, and the harness builds it
smaller with a short read timeout:

=========  ========  ============  ====================  ========
Task       Trackers  Read timeout  Engine                Solver
=========  ========  ============  ====================  ========
``prove``  8         8 cycles      k-induction, depth 4  bitwuzla
``short``  2         1 cycle       k-induction, depth 4  yices
=========  ========  ============  ====================  ========

The ``prove`` task runs on bitwuzla. With yices its induction step was still
open after 42 minutes of processor time and was stopped, while bitwuzla
closes it in under a minute.

Requests are free in every field but their tag, so any port may ask for any
kind of read. Each request carries a tag of the harness in its miss entry
field, and each
response beat carries, in its low data bits, the tag of the read it belongs
to. A burst belongs to the latest read whose AR was accepted with the burst's
ID before its first beat, and bursts of one ID do not interleave. Nothing else
is assumed about DRAM. A burst may be a copy of an earlier one, may come long
after its read timed out, may name a tracker with no read, may have any
length and may stop halfway for any time. The harness picks request tags so
that a beat and a read that could be confused never share a tag. Note that a
copy that starts after its ID has been issued again is, by this rule, the new
read's response, because no tracker can tell the two apart. Such a copy is
left to the record CRC and the header's frame tag (risk R11 of the design
review in ``doc/design_review.rst``).

Both tasks prove that every beat or timeout event of the pool belongs to a
read that was issued and has not yet ended, so no read ends twice and none
ends without its AR, and that the beat of every data event was sent for that
event's read. They also prove the read timeout as the interface document
states it. The harness counts the cycles with RREADY high from each read's AR
until its own last beat at the port. A read whose last beat has not come
within the first T of them has expired or has its end waiting in the event
register, and a read that expired had no last beat within them. The end
that follows an expiry waits only for the event register, which the ring and
the fault queue can hold indefinitely, so that step is not bounded. The
invariants of the harness tie each tracker, the port's read window and drop
flags, both skid entries and the event register to the harness's reads and
bursts. One of them needs timing. A stale beat can sit in the skid's spare
entry behind a beat that waits for the event register, and we show that the
waiting beat's tracker has less time left than the stale beat's tracker. No
timer moves while the spare entry is full, because RREADY is low, so the
stale beat's tracker cannot issue that beat's generation again before the
skid drains. The cover task reaches an end
by data, an end by timeout, the eighth timeout of a header row, a verify read,
a counted stale response, a stale beat dropped with the ID of an open read and
a running read whose timer is held by a full skid.

The fetch engine's bound checker holds the same properties at the full size
in every run that includes the engine. It numbers each tracker's reads and
shadows the response skid with the owner of each beat. A fired event must
belong to the oldest read of its tracker that has not ended
(``read_event_issued``), an event may only be loaded for an issued read
(``read_load_issued``), and a taken beat must be the tracker's current read's
own (``read_take_owner``). A read must expire in the cycle after its first T
cycles with RREADY high have passed without its own last beat at the port
(``read_expires``), and never otherwise (``read_expires_not_early``).

Layout
------

``make pnr`` takes a unit through the stock OpenROAD flow on ASAP7 (synthesis,
floorplan with macro placement, placement, clock tree, global and detailed
routing, and the final report), from the same ``syn/config.mk`` and
``syn/constraint.sdc`` as ``make synth``. The flow takes a design of up to
40,000 cells in one piece. Job control, the write engine, the aperture and the
header manager are laid out alone and at full size, and the ring, the fetch
engine, the compressor and the decompressor as their sub-modules, each whole
and at its default parameters. The pieces go smallest first, so that a run
cut short still gives pass lines. The README's synthesis section lists the
pieces, their sizes and what the split leaves out.
``make pnr UNIT=bdn_job_ctrl`` runs one piece. Each run starts clean, and
``PNR_RESUME=1`` lets the flow continue from the last step it finished.

The flow times the slow corner (WC, SS libraries) and the fast corner (BC, FF
libraries) together and repairs setup and hold at both. After the final step,
``syn/pnr_report.tcl`` reads the extracted parasitics of the routed layout with
propagated clocks and writes the worst setup and hold path of each corner, the
cell area and the routed nets. ``syn/pnr_report.py`` then prints one line per
unit. A unit passes when every signal net with two or more pins has wires, the
detailed router ends with no DRC violation, setup, hold, recovery and
removal slack are zero or more at both corners and the netlist reset check
below passes. A missing
report or a figure that cannot be read fails the unit.

Each piece's ports carry the budgets of ``syn/budgets/<piece>.sdc``, which
``make budgets`` derives from the whole block's synthesis as the README's
synthesis section describes. A port that has no budget there gets half the
cycle. Inputs are driven by a ``BUFx2`` cell and every output drives 4 fF.
An input may change from the clock edge on and an output need only hold until
the edge, so every minimum port delay is 0. The hold margin of the repair
(20 ps) is what each side of a cut keeps against skew between pieces.

Up to placement the port delays count from the ideal clock. After the clock
tree is built, ``syn/port_reference.tcl`` takes the register clock pin whose
slow-corner latency is nearest the mean over the piece's register clock pins,
reads ``syn/constraint.sdc`` again so that every port delay counts from the
clock at that pin, and runs the timing repair of the CTS step under these
delays (the flow's own repair there is skipped). The later steps read the
delays with the pin from the flow's SDC files. For example, an output with a
maximum delay of 2,000 ps must settle 500 ps after the clock edge reaches the
reference pin, whatever the latency of the piece's tree. When the pieces are
put together, the block's clock tree must bring the reference pin of every
piece the same clock at both corners. ``syn/pnr_report.tcl`` gives the pin and
its slow-corner latency in the routed layout, and a piece fails when a port
delay of its final SDC does not count from that one pin.

The reset input of a piece carries the synchronizer's output, with a maximum
input delay from its budget and a minimum of 0, and it is timed like any
other input. OpenSTA checks recovery and removal at the reset pins of the
ASAP7 flops by default and the flow's steps leave that on, so the flow builds
and repairs each piece's reset tree against both checks, and
``syn/pnr_report.tcl`` reports them with the other paths of each corner. A
piece with a reset input fails when either check is missing at either
corner. The top level's distribution of the synchronized reset, from the
synchronizer to the reset input of each piece, is laid out by no run and is
covered only by that budget. ``make synth`` does not time reset pins,
because the reset nets are unbuffered before placement, and at the top the
reset pin only feeds the synchronizer and is a false path.

Netlist reset check
~~~~~~~~~~~~~~~~~~~

``dv/netlist/run.sh <unit>`` simulates the final netlist of a laid-out unit in
Icarus with the PDK's Verilog models of the cells, and ``dv/netlist/run.sh
<unit> synth`` does the same with the netlist from ``make synth``. ``NETLIST``
names another netlist file. The cells' flops are UDPs, so every flop starts at
X. The platform's models of the register-file macros have other pins than
their liberty views, and its single-port RAM models OR a write into the stored
word, so ``dv/netlist/models`` holds our own models of all six macro kinds.
They give X on the read port in every cycle that follows no read. The
testbench is generated from the netlist's port list. It holds every input at
zero, drives reset from X to low for 8 cycles, releases it and checks the
control outputs listed in ``dv/netlist/control_outputs.txt`` at every falling
clock edge for 32 cycles. Data outputs with unknown bits are printed only. A
unit without a reset input must list no control output. The ring bank is the
one such piece: its only flops are the RAM wrapper's read row and hold
registers, and the ring qualifies the bank's outputs with its own read valid.

Top-level test on the block's netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make netlist-test`` runs the reset check on the netlist of ``bdn_fbc`` from
``make synth`` and then one top-level test on the same netlist through
``dv/netlist/run_block.sh`` (``smoke_nv12`` unless ``NETLIST_TEST`` names
another). ``NETLIST`` names another netlist file, and a missing netlist fails
the target. The test uses the top-level testbench and its checks, built with
Verilator but without the bound checkers of ``rtl/bdn_fbc_check.f``, the cover
binds and the ring fault hook, which all reach into the RTL hierarchy
(``BDN_TB_NETLIST`` leaves the hook out of ``bdn_tb_top``). The testbench's
own port checkers stay.

Verilator's build time grows with the square of the number of instances of
one module, and a first build with the cells as module instances was still in
its inliner after 18 minutes. So ``dv/netlist/expand_cells.py`` first writes
every standard cell out as its logic. A combinational cell becomes an assign
built from the gate primitives of the PDK's Verilog model. A sequential cell
becomes a copy of our model in ``dv/netlist/models/asap7_seq.v``, because the
PDK's flops are UDPs, which Verilator does not take, and the flops that ORFS
ships for Verilator have no asynchronous reset. Our flops follow the liberty
functions, with QN low while SETN and RESETN are both low. The only
difference from the PDK's UDPs is that a release of SETN while RESETN is
still low leaves QN low until the next clock edge, which the netlists do not
do because one of the two pins is always tied high. The RAM macros stay
instances of our models. The build is stopped if less than 4 GB of memory is
left on the machine (``NETLIST_MEMORY_FLOOR_GB``).

Two checks of these models were run by hand and are not in the repository.
Our flop and latch models matched the PDK's UDP models over 200,000 random
steps of clock, data, set and reset in Icarus, apart from the release case
above. The expanded netlist of job control matched the netlist with the PDK's
cell models and our flops over 20,000 random cycles with resets in Icarus.

Results
~~~~~~~

The Measured results section of the README gives the layout of each piece
under the current budgets, with its pass or fail line. The final netlist of
job control passes the reset check with its 16 control outputs known, and the
synthesized netlists of the other pieces from ``make synth`` pass with the
control outputs listed for them. The ring bank has no reset input and lists
no control output.

The netlist of the whole block from a run of ``make synth`` on the RTL before
the fill path change passes the reset check and ``smoke_nv12``, both through
``make netlist-test``. The netlist of the committed RTL passes the reset check
with the same 13 control outputs known, and ``smoke_nv12`` has not been run on
it (README, Known issues). The figures below are from the earlier netlist,
which keeps 92 submodules of the block and holds
586,394 cells, 68,540 of them flops (49,041 ``DFFHQx4`` and 19,499
``DFFASRHQNx1``), and 140 macros (100 ``fakeregfile_128x64``, 32
``fakeram7_2048x39`` and 8 ``fakeregfile_64x64``). The times below are from a
shared 8-core machine.

==================================  ==========================================
Figure                              ``bdn_fbc`` netlist
==================================  ==========================================
Reset check                         Pass, 13 control outputs known from the
                                    first cycle after reset
Reset check time, peak memory       167 s, 6.3 GB (iverilog)
``smoke_nv12``                      Pass, 14,989 cycles, DRAM images of both
                                    jobs, read data and the tiering check as
                                    in the RTL run
Verilator build                     992 s (437 s Verilator, 507 s C++ at -O1
                                    with 4 jobs), 4.4 GB peak in one process
Test run                            25 s, of which 19 s simulation (about 790
                                    cycles per second)
==================================  ==========================================

Seven data outputs of the block still have unknown bits after reset, each the
payload of a register without reset that its valid qualifies.

===================================================  ======================================
Output                                               Source
===================================================  ======================================
``s_axi_bid``, ``s_axi_bresp``                       Head of the aperture's write response
                                                     FIFO
``s_axi_rid``, ``s_axi_rlast``                       The aperture's R skid buffer
``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``    Head of the write engine's beat FIFO
===================================================  ======================================

No other test was run on the block's netlist, and the simulation has no cell
delays.

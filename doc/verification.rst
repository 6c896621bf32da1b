Verification
============

The block is checked against one reference model, the Python and NumPy model
in ``dv/model``. It was written from the format document and the interface
document by people who had not read the RTL, and where the two disagree the
documents decide which one is fixed. Test frames are made at test time from
ffmpeg's lavfi sources (``testsrc2``, ``mandelbrot``, ``smptebars`` and
``zoneplate``), so no frame data is kept in the repository.

Testbenches
-----------

The top-level testbench in ``dv/tb`` drives ``bdn_fbc`` through its ports only.
Its codec model writes whole-tile bursts and reads the reference frame with a
motion-search pattern. Burst gaps come from a Markov-modulated ON-OFF source
whose gap lengths are drawn from alias tables built by Walker's method, as in
the traffic source of the reference *ATM layer performance measurement by FPGA
prototyping*. The DRAM model answers after 100 to 250 cycles, reorders
responses across IDs and interleaves read data. A collector stamps every codec
transaction with a sequence number, a departure time and a CRC-32 of its
expected data, and checks order, loss, duplication, data and latency on
arrival. It reports the one-point delay variation of tile arrivals as that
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

======================  =========================================================
Test                    What it checks
======================  =========================================================
``smoke_nv12``          An 8-bit frame is written and its DRAM image compared
                        with the model's, then read back as the next job's
                        reference and compared tile by tile
``smoke_p010``          The same at 10 bits
``readback_hits``       Reads that hit in the ring, merge onto fills and miss
                        outside the window, with windows advancing in both planes
``wrap``                Regions of 64 sectors, so records straddle each region's
                        end
``jobs_back_to_back``   Five jobs through the shadow with format changes from 8
                        to 10 bits and back
``latency``             First-beat latency of isolated ring hits, and under
                        full-rate writes
``frame_end``           An AR and an AW in the first cycle after the last write
                        response of a frame with no job armed
``reset_traffic``       Reset with reads, writes and fills outstanding, then an
                        AR, an AW and an APB access in the first cycle after it
``fault_causes_nv12``   Every reference-side cause at 8 bits on luma and chroma
                        (CRC, length, header parity, reserved bits, mode and
                        sector count, mode invalid, frame tag, fill read error
                        and timeout, header row read error and timeout), with
                        concealment and then with SLVERR
``fault_causes_p010``   The same at 10 bits
``fault_misses``        Misses below the windows whose record read fails or
                        times out, and a failed miss header read, at 8 bits with
                        concealment and at 10 bits with SLVERR
``write_faults_p010``   Record writes at 10 bits that time out and recover, fail
                        twice or time out twice, and a failed header line write,
                        then the frame read back with SLVERR
``verify_read``         Headers with two flipped bits that keep their parity
                        (header cause) and prefixes with flipped length bits
                        (length cause), at both depths
``verify_window``       A verify read that ends after its tile's row has left a
                        32-row chroma window
``fault_backlog``       Three failed header rows and repeated misses of a
                        failing tile with the fault log read only at the end,
                        so that records and overflows count each tile once
``abort_reads``         Abort with 32 DRAM reads outstanding and a write retry
                        pending, then a job that runs to the end
``abort_switch``        Abort while a job drains with the next one armed
``abort_timeouts``      Abort with fills, misses and header row reads whose
                        responses come just before and just after the timeout
``stale_response``      A read response sent twice, the copy arriving after the
                        tracker was given a new tile and before its read was
                        accepted, or later while the tracker is idle
``registers``           Reset values, refused accesses, byte strobes, reads that
                        break each burst rule, the shadow against the active
                        copy, and an AW and an AR in the first cycle after the
                        last write response of a frame with a shadow armed
``counters``            Interrupt handling as firmware does it, then
                        ``FAULT_COUNT`` and the counter registers against the
                        logged records and the DRAM traffic
``region_full``         A luma region that holds two rows of the window while
                        chroma prefetches its whole window
``miss_run``            Reads outside the windows only, with runs of three reads
                        below them that must not move them
``advance_queue``       Window advances with reads queued behind them
``miss_burst``          Bursts of 32 tiles of rows the windows have left, so that
                        every tile misses and the miss buffer fills
``intra_skip``          A skip far down a 64x2048 frame, then ring hits again,
                        with their first-beat latency
``perf_p010``           A 1920x1088 P010 frame with DRAM latency 100 to 250
``campaign_ci``         300 injected faults over full jobs (corrupt records and
                        headers, error, dropped and late responses, ring
                        double-bit errors), checked for tile, cause,
                        concealment and unaffected data
``detection_ci``        1,000 random corruptions of 4 to 16 record bits
======================  =========================================================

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
latency, so a pause only counts when it also covers the reads at that rate.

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
``dv/tb/checkers``. ``bdn_tb_cover`` is bound into ``bdn_fbc`` and
``bdn_tb_cover_write`` into each write tracker, and both take their signals
from inside the units by hierarchical reference. ``bdn_tb_cover_codec`` is
bound into the compressor, in the top-level testbench and in the compressor
bench, because the record sizes at the raw size come from the directed tiles
of that bench. A point bound into several instances counts the hits of all of
them. The run fails when a cover point has no hit or does not reach the data,
and names the point. The report gives the hits of each point and the runs that
hit it. Every point except ``c_reset_traffic`` counts only while the reset
is released, because the flops start from random values.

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
===========================  ============================================  =================================

Cases planned and not yet built
-------------------------------

The following cases have a rule in the documents but no test or proof yet:

* The round trip proof through the record assembler and the record load
  (mode choice, prefix, CRC, raw and constant records as the assembler builds
  them), which needs both parameterized in tile size, and the same proof for
  tiles back to back and with more than two stall cycles.
* A full proof of the decompressor's tile time with record load and output
  holds, and at the 32x4 tile size.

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

The same two properties run in every unit run as concurrent assertions. The
compressor's checker decodes every record from the rules of
``doc/format.rst``, with a decoder of its own, and compares the result with
the tile that went in (``assert_round_trip``). The decompressor's checker
times one tile at a time from the take of its row 0, or from the last cycle in
which a record load or the output held the unit, to the last pair of its last
row, and fails past 40 cycles.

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

Cases planned and not yet built
-------------------------------

The following cases have a rule in the documents but no test or proof yet:

* The round trip proof through the record assembler and the record load
  (mode choice, prefix, CRC, raw and constant records as the assembler builds
  them), which needs both parameterized in tile size, and the same proof for
  tiles back to back and with more than two stall cycles.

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
the 32x4 bound with holds. Its value of 40 cycles is above the proved 28.

Layout
------

``make pnr`` takes a unit through the stock OpenROAD flow on ASAP7 (synthesis,
floorplan with macro placement, placement, clock tree, global and detailed
routing, and the final report), from the same ``syn/config.mk`` and
``syn/constraint.sdc`` as ``make synth``. The flow takes a design of up to
40,000 cells in one piece, so the units below that size are laid out alone and
at full size: job control, the write engine and the aperture, in that order.
``make pnr UNIT=bdn_job_ctrl`` runs one of them. Each run starts clean, and
``PNR_RESUME=1`` lets the flow continue from the last step it finished.

The flow times the slow corner (WC, SS libraries) and the fast corner (BC, FF
libraries) together and repairs setup and hold at both. After the final step,
``syn/pnr_report.tcl`` reads the extracted parasitics of the routed layout with
propagated clocks and writes the worst setup and hold path of each corner, the
cell area and the routed nets. ``syn/pnr_report.py`` then prints one line per
unit. A unit passes when every signal net with two or more pins has wires, the
detailed router ends with no DRC violation, setup and hold slack are zero or
more at both corners and the netlist reset check below passes. A missing
report or a figure that cannot be read fails the unit.

Every port other than the clock has a maximum delay of 500 ps and separate
minimum delays of 50 ps on inputs and 20 ps on outputs. The reset input carries
the same input delays and is a false path, because inside the block it is
driven by the reset synchronizer and its release is timed in the block's own
run.

Netlist reset check
~~~~~~~~~~~~~~~~~~~

``dv/netlist/run.sh <unit>`` simulates the final netlist of a laid-out unit in
Icarus with the PDK's Verilog models of the cells. Their flops are UDPs, so
every flop starts at X. The platform's models of the register-file macros have
other pins than their liberty views, so ``dv/netlist/models`` holds our own,
which give X on the read port in every cycle that follows no read. The
testbench is generated from the netlist's port list. It holds every input at
zero, drives reset from X to low for 8 cycles, releases it and checks the
control outputs listed in ``dv/netlist/control_outputs.txt`` at every falling
clock edge for 32 cycles. Data outputs with unknown bits are printed only.

Results
~~~~~~~

Job control was run through the flow on the RTL of this branch. It has 12
register-file macros (``fakeregfile_128x64``) for the tile bitmap, and the
floorplan gives a core of 14,638 um2 at 43 % utilization. Synthesis to the end
of global routing took 37 minutes with two threads on a shared machine. The
detailed router's first pass took another 33 minutes and left 5,488
violations, most of them end-of-line keep-out and spacing on M2, and its
later passes had not ended when this section was written. The figures below
are therefore from the layout after global routing, with parasitics estimated
from placement, and the unit has no pass or fail line yet.

==========================  ===================
Figure                      ``bdn_job_ctrl``
==========================  ===================
Cells (without tap cells)   22,680
Macros                      12
Area (um2)                  2,887 cells, 3,371 macros
Setup slack, slow corner    +574 ps
Setup slack, fast corner    +1,066 ps
Hold slack, slow corner     +68 ps
Hold slack, fast corner     -12 ps
==========================  ===================

The synthesized netlist of job control passes the netlist reset check (15
control outputs known from the first cycle after reset). Its ``job_desc``
output still has unknown bits after reset, which the check prints only.

The worst hold path at the fast corner runs from the input port
``apt_job_tile_pos`` straight to the read address of the bitmap macro. The
input's minimum delay is counted from an ideal clock, while the macro's clock
arrives 268 ps late through the clock tree, so the flow puts about 20 hold
buffers on each of these address bits. The global router's own parasitics
give no hold violation, and the final figure will come from the extracted layout.

The write engine, the aperture and the units above 40,000 cells were not laid
out. Those are the header manager (40,411 cells in the block), the ring, the
fetch engine, the compressor and the decompressor, and the whole block was not
laid out either.

The netlist of the whole block has not been simulated. A top-level test on it
would need the netlist of ``bdn_fbc`` from ``make synth`` (576,019 cells in its
last run), models of the ASAP7 cells and of the six macro kinds that Verilator
can build, and a build of the top-level testbench without the bound checkers
and the ring fault hook, which both reach into the RTL hierarchy. The
testbench is built with Verilator, which does not take the PDK's UDP flops,
and the simplified flops that ORFS ships for it have no asynchronous reset.

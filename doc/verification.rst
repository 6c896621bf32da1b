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
vector files from the model. The other units have smoke benches that were
written with their RTL. They catch local faults early, but their expected
values come from models in the bench, so the top-level tests are what stands
for those units.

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
``perf_p010``           A 1920x1088 P010 frame with DRAM latency 100 to 250
``campaign_ci``         300 injected faults over full jobs (corrupt records and
                        headers, error, dropped and late responses, ring
                        double-bit errors), checked for tile, cause,
                        concealment and unaffected data
``detection_ci``        1,000 random corruptions of 4 to 16 record bits
======================  =========================================================

``make campaign`` runs the full campaign of 5,000 faults and the detection
measurement over 10,000 trials. The testbench document describes the fault
kinds and checks.

Unit runs are listed by their benches' ``run.sh`` scripts in ``dv/unit``.

Cases planned and not yet built
-------------------------------

The following cases have a rule in the documents but no test yet, because the
feature behind them is not built:

* The verify read of a record that disagrees with its header (the header or
  record cause decided by the CRC over a second read). Its fault mark must carry
  the full tile row and be dropped when the row slot holds another row by the
  time the read ends. The planned test runs a 32-row chroma window, starts a
  verify read at row 0 and advances the window to row 32 before it ends.
* Abort with 32 reads outstanding and a write retry pending, and an abort
  during a job switch.
* The round trip proof on a 4x2 tile of 4-bit samples, which needs the codec
  units parameterized in depth and width.

Formal
------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``. ``make model``
runs the two Murphi models of the read protocol and the lookup pipeline. Their
results are in the README.

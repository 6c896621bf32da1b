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
the top-level tests are what stands for those units.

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
======================  =========================================================

Unit runs are listed by their benches' ``run.sh`` scripts in ``dv/unit``.

Cases planned and not yet built
-------------------------------

The following cases have a rule in the documents but no test yet, mostly
because the feature behind them is not built:

* Top-level tests of the verify read. It is built, but so far only the unit
  benches cover it: the verify request at the decompressor's ports, the causes
  of a pass, a CRC failure, an error response, a timeout and an abort, and a
  verify read that ends after its row has retired (fetch bench runs
  ``verify_s17`` and ``ring_verify_s18``). The planned tests flip two header
  bits in the sector and mode fields, and prefix length bits, and check the
  logged cause. The mark of a verify read must carry the full tile row and be
  dropped when the row slot holds another row by the time the read ends. That
  test runs a 32-row chroma window, starts a verify read at row 0 and advances
  the window to row 32 before it ends.
* The fault campaign of 5,000 injected faults and the detection measurement of
  random corruptions of four or more bits.
* Abort with 32 reads outstanding and a write retry pending, and an abort
  during a job switch.
* The round trip proof on a 4x2 tile of 4-bit samples, which needs the codec
  units parameterized in depth and width.

Formal
------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``. ``make model``
runs the two Murphi models of the read protocol and the lookup pipeline. Their
results are in the README.

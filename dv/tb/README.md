# Top-level testbench

The testbench drives `bdn_fbc` from its ports only. A codec model writes whole
frames into the aperture and reads the reference frame back, a DRAM model sits
on the memory port, and an APB driver programs each job and services the
interrupt. Expected values come from the reference model in `dv/model`, which
writes the frames, the DRAM image after each job and the decoded reference
tiles. The testbench never computes an expected value itself.

```
dv/tb/run.sh <test> [seed]
make test     # unit benches, model tests and every test of dv/tests/ci_tests.txt
make perf     # the tests of dv/tests/perf_tests.txt, outside CI
```

`run.sh` builds the simulator once into `build/tb/obj` (again when a source
changes), makes the case folder `build/tb/<test>` with `dv/scripts/make_case.py`
and `dv/model/job.py`, runs it and prints PASS or FAIL. A missing ffmpeg,
model failure, watchdog, assertion failure or any mismatch is a FAIL and exits
nonzero. The simulation log is `build/tb/<test>/sim.log`. With `TB_BINARY`
set, `run.sh` runs that simulator instead of building one and puts the case
folders under `TB_CASES`, which is how `dv/netlist/run_block.sh` runs a test
on the block's netlist.

## Models

The codec model writes each frame tile row by tile row, luma and chroma
interleaved by row pairs, in INCR bursts of 1 to 32 whole tiles (16 in P010).
Every access carries the job's frame parity in address bit 25, and software
flips the parity from one job to the next. A case can replace the write order
with a plan of its own (see below).
Its reads follow a pattern chosen per job. The gap in front of every burst
comes from a Markov-modulated ON-OFF source. Each state draws its gaps from an
alias table that is built with Walker's method, and the state changes with a
fixed probability per burst, so the sojourns are geometric. BREADY, RREADY and
WVALID are throttled at random. A write after the last one of a frame is held
until the job's reads have all been issued, and the next job's traffic starts
in the cycle after the last write response, as a codec would do.

The DRAM model is a sparse byte memory with 100 to 250 cycles of latency per
transaction. Responses are reordered across IDs and read data is interleaved
across IDs, while the order within one ID is kept. It checks INCR, 16-byte
beats, alignment, 4 KiB crossings and WLAST. A case can give chosen
transactions their own response and latency, picked by address and by how
many accesses of that address came before (a record write and its retry are
the first and second write of one slot). It can also hold one write
address: the writes of a chosen slot after the first are kept waiting with
AWREADY low, and every other address is taken one cycle after it is
presented. The model also checks that a valid header only lands after a
record write of its own tile with the sector count it gives has been
answered with OKAY. A header that lands while a newer write
of the same tile is still unanswered is legal (the first of two writes of one
tile) and is only printed. Only OKAYs of the current job count, because the
slots of a target buffer forget their earlier OKAYs when a job that writes the
buffer is armed (unless a write to the buffer is still in flight then, which
the log notes). A record write of a slot whose earlier write is unanswered
and still inside the write timeout is an error, because the second write of a
tile must wait for the first one's response. A write issued on an ID that
still owes an earlier write is an error too, unless every ID owes one. A
write is owed until its response comes, or until eight write timeouts of the
job that issued it have passed since its address, whatever the timeout of the
job running then. The model takes that timeout from the write's target
buffer, as the shorter of the last two jobs armed on it. A write outside every
target buffer has no timeout and is not checked, and the fault campaign fails
on such a write.

For every header line write the model notes the first tile whose header it
carries (the lowest header with its strobes set) and whether it repeats a
failed write of the same line. A write has failed when it got an error
response, none, or one past the write timeout. An expected `header_write`
record must name the first tile of a failed write of its line issued since
its job was armed, with the recovered bit set for a first attempt and clear for a repeat, and
each failed write accounts for one record. Because the header manager can
write a line in parts, the named tile need not be the line's first one, and
the second failed write of a line need not be the first one's retry.

Responses of one ID keep their order, so a response that is held back holds
every later write of the same ID behind it, as AXI requires. A write that the
model answers later than the write timeout, or not at all, may time out in the
block, so one `write_timeout` record for its tile is accepted even where the
case lists none. Every response sent past the write timeout is printed with
the writes of the same ID that wait behind it.
At the end of a run the model prints the cycles in which it held read data
while RREADY was low, and the longest run of them.

A case can time whole-tile reads against the end of their tile's prefetch
fill (`bdn_tb_fill_end.svh`). The first record read of a named tile in its job
is its fill, because the codec has not asked for the tile yet. The DRAM model
holds the last beat of each such fill, and the tiles are then taken one at a
time. For a negative offset the codec presents its read at once and the last
beat is released so that it is taken that many cycles after the AR handshake.
For a zero or positive offset the last beat is released at once and the read
is presented so that its handshake comes that many cycles after the beat. A
stall on either side shifts the measured offset, which is printed per tile. A
second record read of a timed tile before its read has returned, or within
3,000 cycles after it, is an error, because it is a miss where the read should
have merged onto the fill or hit.

The collector gives every codec transaction a sequence number, a departure
time (the address handshake) and a CRC-32 over its expected data. Reads must
come back whole, in AR order and with the expected data, and write responses in
AW order. For each job it reports the first-beat and last-beat read latency,
the AW-to-B latency, the one-point delay variation of tile arrivals and the
sample rates.

The trace in `bdn_tb_trace.svh` writes `trace.txt` into the case folder: every
DRAM read and write address handshake, every codec read with its job and the
first beat of each codec read, the cycles at which each job was armed and seen
complete, resets, and the counters 0x140 to 0x15C read over APB at each job end.
A test that arms the case's jobs again from the first one (`abort_sweep`,
`abort_takeover`) writes a restart mark, and the check takes what follows on
its own, as after a reset.
After a passing simulation `run.sh` runs `dv/model/check_trace.py` on it, and
any mismatch with the tiering model fails the test. The check writes
`dram_reads.txt` with the kind of every DRAM read (header row, miss header
line or record), its job and its tile, and its findings to `tiering.log`. The rules it holds are in
the read path section of `doc/architecture.rst`, and the verification
document describes how the check applies them (the miss header line rule among
them).

Bound checkers in `checkers/` hold the handshake rules of both AXI ports and
of APB: valid held until ready, payload stable while stalled, WLAST and RLAST
on the right beat, known valids, and every valid low in reset.
The cover modules next to them (`bdn_tb_cover*.sv`) hold the cover points
of the test plan, which `make coverage` counts (see the Coverage section of
the verification document). One more point, `c_write_fault_wait`, sits in
the aperture's checker in `rtl/check`.

## Tests

| Test | What it does | Checks beyond data and order |
| --- | --- | --- |
| `smoke_nv12` | 256x64 NV12 frame written, then read back as the next job's reference | DRAM image of both jobs |
| `smoke_p010` | The same in P010 | DRAM image of both jobs |
| `readback_hits` | Reads of fills in flight, ring hits, misses below the windows, then both windows walked down, at 8 and 10 bits. Six reads per job are taken 32 to 96 cycles before the last beat of their tile's fill | `TILES_MERGED` grows by at least six per job, DRAM record reads per reference tile are printed |
| `fill_end_reads` | 17 whole-tile reads per job, each taken at its own offset from 4 cycles before to 12 cycles after the last beat of its tile's prefetch fill, with the job's other reads held until they are done, then the frame in raster order, at 8 and 10 bits | No second record read of a timed tile, measured offsets printed |
| `wrap` | Ring regions of 64 sectors for luma and then for chroma | |
| `jobs_back_to_back` | Five jobs armed through the shadow, 8-bit, 10-bit, 8-bit, with frame size changes | DRAM image of every job |
| `latency` | Isolated single-tile ring hits at both depths, then the same under full-rate writes | First beat at most 24 cycles isolated, 99th percentile at most 40 under writes |
| `reset_traffic` | Reset in mid-job, an AW, an AR and an APB read in the first cycle after it, then the job again | Both probes answered with SLVERR, the read with zeros, `ILLEGAL_READS` is 1 |
| `frame_end` | An AW and an AR in the cycle after the last write response of the last frame, with no shadow armed | Both wait for the drain and get SLVERR, the read with zeros |
| `rewrite_tiles` | One tile written twice with new content the second time, rejected partial writes each followed by a good rewrite, and the frame read back while the next frame's last tile comes after a 4,000-cycle gap, then the same at 10 bits | Last write wins in DRAM and in the read data, one `partial_write` fault per rejected write, no job completes before its last tile |
| `parity_repeat` | Last tile of a frame rejected for a missing strobe and repeated with the frame's parity while the next job is armed, once right after the SLVERR and once 3,000 cycles later | The repeat either repairs the frame or gets SLVERR, and the DRAM image matches whichever happened. The next frame's image matches the model with exactly one record write per slot |
| `late_write_response` | Record write responses held past the write timeout, one while its retry is outstanding and one until its record entry is reused, then a record write that gets SLVERR twice, then the frame read back | Headers after their data, the failed tile's header invalid, `write_timeout` and `write_error` faults with the right tiles and recovered flags, the failed tile read back concealed with a `header` fault |
| `rejected_burst` | Four-tile write burst whose last tile misses a strobe, then the frame read back, then a three-tile burst rejected the same way at 10 bits | All four headers invalid, one `partial_write` fault, the four tiles read back concealed with `header` faults |
| `job_switch_late` | Prefetch fills at the edge of the read timeout and past it (one past two timeout periods), with the job switch before the late data arrives, and the next job's reference at the same tiles and tag | Timed-out tiles concealed with `read_timeout` faults, every read of the next job correct, `STALE_COUNT` 3 |
| `fault_causes_nv12` | Two 8-bit jobs with a preloaded reference carrying one corrupt tile per cause on each plane (CRC, length, header parity, reserved bits, mode and sector count, mode invalid, frame tag), fills that get an error response or time out, and header rows that do, first with concealment and then with `conceal_slverr` | Each fault once with its tile and cause, concealment or SLVERR on every beat of exactly the faulted tiles, `STALE_COUNT` for the late responses |
| `fault_causes_p010` | The same at 10 bits | As above |
| `fault_misses` | Single-tile reads far below small windows whose record read fails or times out, and one whose miss header read fails, then the rest of the frame, at 8 bits and at 10 bits with SLVERR | Read error and timeout faults of the missed tiles, header read faults for the whole header line |
| `write_faults_p010` | 10-bit record writes that time out once, fail twice and time out twice, a header line write that fails once, then the frame read back with SLVERR | Recovered flags, invalid headers of the lost tiles, the `header_write` fault, SLVERR reads of the lost tiles |
| `verify_read` | Headers with two flipped bits in the mode or sector fields that keep the parity, and records with flipped prefix length bits, at both depths and in both concealment modes | Header cause when the verify read passes, length cause when it fails or the prefix fits no mode |
| `verify_window` | Verify read of chroma tile 0/0 in a 32-row window held for 1,900 cycles while the codec moves the window to row 32 | Header cause, and row 32 in the same row slot reads back its own data |
| `fault_backlog` | Three header rows of a 16-tile frame fail, and a tile below the window is missed three times with an error each time, with the fault log read only after the job | Records plus `FAULT_OVERFLOW` count each faulted tile once, `FAULT_COUNT` per cause |
| `timeout_stall` | A 256x96 NV12 frame, read timeout 400, whose six fills of luma row 0 get SLVERR at job start while the fault log's filter is still being cleared. The failed fills fill the tracker's fault queue and hold RREADY low until the log takes records again | The six `read_error` records and no other fault, every other tile read back correctly, `STALE_COUNT` 0 |
| `timeout_long` | The same with read timeout 2000 | As above |
| `timeout_short` | The same frame with read timeout 400 and no DRAM fault | No fault |
| `timeout_rready` | A 256x96 NV12 frame and then a P010 frame read back in raster order with the codec's RREADY at 15 percent, read timeout 400 and no DRAM fault | No fault and no concealment. The slow codec does not back up the block's response buffer, since the DRAM RREADY drops for about ten single cycles per run, so the test shows that codec back-pressure alone times out no read. A timeout of 300 is too short for the DRAM model, which at job start answered reads up to 374 cycles with RREADY high after their address |
| `abort_reads` | Abort once 32 DRAM reads are outstanding and a record write retry is pending, then a normal job | See the abort checks below |
| `abort_switch` | Abort while a job drains with the next job armed, then a 10-bit job | Armed job dropped, see the abort checks below |
| `abort_timeouts` | Abort with fills, misses and header row reads whose responses come just before and just after the read timeout | `STALE_COUNT` for the late ones, see the abort checks below |
| `stale_response` | The DRAM model sends a read response a second time once the same ID is presented again and before it is accepted (three times per job), and once some hundred cycles later while no read of that ID is outstanding, at both depths. A duplicate whose ID is not presented again within 1,000 cycles is sent the second way | `STALE_COUNT`, at least one duplicate ahead of an AR, no fault and no wrong data anywhere |
| `registers` | Reset values, PSLVERR for read-only, write-only and unmapped offsets, byte strobes, ten reads that each break one burst rule, then three jobs each armed while the one before runs, the next frame's first write and read presented in the first cycle after the last write response | Nothing changed by a refused write, `ILLEGAL_READS`, shadow and active copy apart while armed |
| `counters` | Two jobs with faults of four causes and a rejected burst, with interrupt handling as firmware does it | `FAULT_COUNT` per cause against the records, the refused-write and bandwidth counters against the DRAM model's figures, the tile counters against the tile requests |
| `region_full` | A 64-sector luma region against a 16-row window while chroma prefetches freely, raster reads with pauses, then the planes swapped at 10 bits | Tiering check: no region overflow, the window's raster prefix filled after each pause |
| `miss_run` | Reads above the advanced windows and runs of three reads below them | Every read outside the windows misses, no window skips |
| `miss_burst` | Bursts of 32 tiles of rows that a 2048-wide frame's windows have left, two in luma and two in chroma, then the rest of the frame | Tiering check of the missed bursts. The miss buffer fills, which `make coverage` shows |
| `advance_queue` | Rows read with no gap and slow RREADY, each followed by a read of a row the advance may have retired, with one pause halfway, at 8 and 10 bits | Tiering check with reads queued behind every advance, the moved windows filled after the pause |
| `intra_skip` | Isolated hits at the top of a 64x2048 frame, four reads far below both windows, then hits in the moved windows, at 8 and 10 bits | Ring-hit first-beat latency at most 24 cycles, 40 at the 99th percentile, rows in between never read |
| `pause_header_row` | Four reads of chroma row 5 below a two-row chroma window, the fourth of which moves the window onto rows 4 and 5, then a 4,000-cycle codec pause and the rest of the frame. Then the same at 10 bits with a luma move onto rows 9 to 12, and at 8 bits with the header rows of luma rows 4 and 8 and chroma row 5 failing | The pause rule applies after each move (`settle_expect`), and the header rows and fills of the moved window are read within the pause |
| `late_write_reuse` | A `WT` trap in each of three jobs, whose held response comes back four write timeouts after its address as OKAY, then as SLVERR, then six write timeouts after it as OKAY across the switch into the next job, while the codec keeps writing, with every frame read back by the job after it | The late response is ignored: no header before its own tile's OKAY, no `write_error` record, one recovered `write_timeout` per trapped tile, DRAM images and read data as the model's |
| `parity_cross` | A write and a read of the other parity while the frame is written, then the next job armed with the running job's parity and a write and a read of the other parity presented right after the last write response | All four answered with SLVERR, no fault record, `REFUSED_WRITES` and `ILLEGAL_READS` counted within 16 cycles of the response, DRAM images as the model's |
| `shadow_rewrite` | A decoy descriptor armed behind a running job, then the shadow rewritten with the real one while armed | `STATUS.armed` kept, the active copy and the job are the rewritten ones |
| `fault_log_race` | Six failed header rows of a 64-tile frame, so that 384 records stream into the log while the handler drains it | Every faulted tile read from the log or counted in `FAULT_OVERFLOW`, the log full at least once, `FAULT_COUNT` per cause |
| `abort_verify` | Abort once the verify read of the first of five tiles with two flipped header bits is issued, then a normal job | The abort checks, no new DRAM request after the abort, and the length cause for every logged tile whose verify read was never issued |
| `abort_sweep` | One job per offset of the `CTRL.abort` access from the `CTRL.arm` access, 2 to 40 cycles, while the prefetcher issues its first header row reads and DRAM answers every read 300 cycles after its address and takes read addresses at random half the time. Each aborted job is followed by a job armed as soon as `abort_done` is seen. The trace check takes each pair on its own | The abort checks, `abort_done` not before the last beat or response of every DRAM access (checked in the cycle the interrupt rises), `STATUS` idle then, and the next job completes (`JOB_COUNT`) with its DRAM image |
| `arm_first_cycle` | A one-tile write, and in the next job a one-tile read, presented in the cycle after the `CTRL.arm` access of an idle block, with a `STATUS` read set up in that cycle. Then a chain of jobs whose last record write response is held and released alone, with the next frame's first write and read held at the switch. The first job measures the delay from that response to the completion, and each later one arms the next job aimed at -1, 0 and +1 cycles from its completion as predicted by the delay of the job before, then at 0 until one arm has landed in the completion cycle | `STATUS` active with the job's parity, each access held through the 768-cycle bitmap clear and served with OKAY and the expected data, `REFUSED_WRITES` and `ILLEGAL_READS` zero. In the chain the outcome follows where the arm landed against the completion, which is the cycle before the first one with the `job_done` interrupt up. An arm in or before the completion cycle has the held write and read served with OKAY and the expected data, taken at least 768 cycles after the completion. A later arm has both answered with SLVERR (the read with zeros) and counted in `REFUSED_WRITES` and `ILLEGAL_READS`, and the tile is then written again and the read repeated. Every job completes with its DRAM image, and the test fails unless at least one arm landed in the completion cycle |
| `abort_takeover` | Rounds of three jobs. The first job's header line write responses are held at its end, with the second job armed behind it and the next frame's first write and read held at the switch. The newest held response is released last, at a cycle chosen so that `CTRL.abort` lands at the round's offset from the first job's completion, from 2 cycles before to 4 cycles after it. The header line writes that waited behind it then go out and are answered at the fixed DRAM latency, so the completion follows the release by a fixed delay. The 4-cycle round goes first. Its abort is placed once the `job_done` interrupt is up, and it measures that delay and the one from the job's last DRAM write response to its completion. DRAM answers one record read of the first job after its read timeout, a little after each abort. The third job is armed at `abort_done`, writes its frame and reads its reference | The abort checks. Each abort must land at its offset, counted from the completion seen (the cycle before the `job_done` interrupt rises) or, when the abort comes first, from the completion that the first job's last DRAM write response predicts, and that response must come when the release predicts. An abort before the completion leaves `job_done` clear, `JOB_COUNT` as it was and the first job in the active copy. An abort after it finds the first job counted and the second one's tags in the active copy. In the completion cycle either outcome passes if `job_done`, `JOB_COUNT` and the active copy agree, and the log names the one seen. `STATUS.armed` is clear in the first read after the abort and `STATUS` is idle at `abort_done`. The held write and read get SLVERR (the read with zeros) and count in `REFUSED_WRITES` and `ILLEGAL_READS`. The late read logs one cause 6 record and one `STALE_COUNT` per round. The first job's DRAM image matches in every round, and the third job completes with its image and read data |
| `abort_armed` | Three rounds, each with an 8x2-tile NV12 job aborted in mid-frame, with half its reads issued, codec reads outstanding, its last writes still to come and DRAM busy. The codec spaces its bursts 16 cycles apart so that the frame lasts long enough to be caught in the middle. In the first round the next job is armed behind the running one. In the second its descriptor is in the shadow and `CTRL.arm` is written once a `STATUS` read during the abort shows `aborting`. In the third the abort is a `CTRL` write of 3, which arms the descriptor in the shadow in the same access. `STATUS` is read over and over until `abort_done`, and then the dropped job is armed again and runs | The abort checks. `STATUS` reads active and armed (first round) or active only (second and third rounds) before the abort. In the first read after the abort `armed` is clear and `aborting` set, `armed` stays clear in every read up to `abort_done`, and a read after the arm must still show `aborting`. `IRQ_STATUS` shows `abort_done` without `job_done`. After `abort_done` `STATUS` is idle and `JOB_COUNT` and the active `TAGS` (0x0C8) are as before the abort, so the dropped job has not started. `REFUSED_WRITES` grows by the probe write, and by one more only when a write was presented at the abort. The job armed again after `abort_done` completes with its DRAM image and read data |
| `fault_once_irq` | A corrupt luma tile below the window read once and the interrupt serviced and cleared, the tile read again below the window, the window moved onto it so that its fill gets SLVERR, the tile read inside the window, then a corrupt chroma tile read, with the interrupt masked to the fault bits | No record, no count, no `fault_logged` and no interrupt from the repeats, the interrupt and one record for the other tile, `FAULT_COUNT` per cause |
| `apb_after_reset` | Three resets, each followed by a TAGS write whose setup phase is sampled at the first, second or third rising edge after `rst_n` rises, with a codec write and read at the same edge, then a job | The write completes without PSLVERR once PREADY rises and reads back, both codec probes get SLVERR, `ILLEGAL_READS` and `REFUSED_WRITES` 1, no fault and no interrupt |
| `retire_both_planes` | A 64x2048 frame whose first fills of luma row 1 and chroma row 0 are held for 2,500 cycles, moves of both windows onto those rows within a few reads, then skips of both planes far down followed by moves of both | Tiering check; the dispatch arm for both planes freeing at once, which `make coverage` shows |
| `reject_fault_backlog` | Sixteen groups of four back-to-back single-tile writes rejected for a missing strobe while six failed header rows of a 64-tile frame stream 384 records, with the log read only at the end | Records plus `FAULT_OVERFLOW` count each faulted tile and each rejected burst once, `FAULT_COUNT` per cause, `REFUSED_WRITES` |
| `ecc_saturate` | One bit flipped in every ring word (`bdn_tb_ring_sweep`) once the whole reference is in the ring, then every tile read once with isolated reads in the first job, and twice at full rate on five-sector records in the second | Every read a ring hit, `ECC_CORRECTED` equal to the words of the loaded records (twice the header's sector count per tile request) |
| `verify_fill` | Three tiles per job with a header sector swap or a prefix length fault. The header row read of each tile's row is held so that the codec's read of the tile misses, the miss's record read is held until the tile's prefetch fill has been issued, and the fill is held until the verify read has ended and the fault is logged. The tile is then read with the fill still held, 12 to 96 cycles after the fill's last beat and twice more 600 cycles apart, then the whole frame is read, at 8 bits with concealment and at 10 bits with SLVERR | The first read a miss, one record per tile with the interrupt, `FAULT_COUNT` per cause, the two late reads concealed at lookup (`TILES_FAULTED`), one verify read and two record reads (miss and fill) per tile and job, and `verify_limit` 1 in the trace check |
| `verify_ahead` | Three tiles per job with a header sector swap or a prefix length fault. The header row read of each tile's row is held, so the codec's read of the tile misses and the prefetch walk stops ahead of it. The miss and its verify read end and the fault is logged before the header row is released, and the tile is read 40 to 600 cycles after the walk's fill of it has ended and once more 600 cycles later, then the whole frame is read, at 8 bits with concealment and at 10 bits with SLVERR | The first read a miss, no record read of the tile before the release, one record per tile with the interrupt, `FAULT_COUNT` per cause, both later reads concealed at lookup (`TILES_FAULTED`), one verify read and one or two record reads (miss and fill) per tile and job, and `verify_limit` 1 in the trace check |
| `miss_lines` | Single-tile reads back to back on distinct header lines far below both windows of a 512x256 frame, in groups of three luma and three chroma misses, each group closed by a hit in row 0 of both windows so that no window skips, then four reads that move the luma window to row 47 and one single-tile read of every row it has left. DRAM latency is 200 to 250 cycles. The 8-bit job starts the reads once the prefetcher is idle and answers the miss header reads of every twelve misses so that their lines arrive together. The 10-bit job starts them at once while its first 48 fills, answered after 1,800 cycles, hold every tracker | Tiering check with the miss header line rule. The check prints how many misses waited at once and on how many distinct header lines, 15 or 16 at 8 bits and 12 to 14 at 10 bits at seeds 1 and 2 |
| `ecc_paced_reads` | One bit flipped in every ring word once the whole 8-bit reference is in the ring, then every tile read once as single-tile reads, one every eight cycles. Both decompressors keep up at close to 16 samples per clock, so the five-sector records load 1.25 corrected words per cycle | Every read a ring hit, `ECC_CORRECTED` equal to the words of the loaded records. The ring checker's `c_corrected_backlog` shows that the corrected words got 1,023 ahead of a drain of one per cycle |
| `perf_p010` | 1920x1088 P010 frame written at full rate, then read back at full rate | At least 3.8 samples per clock compressing and 7.2 decompressing |
| `perf_nv12` | 1920x1088 NV12 frame written at full rate, then read back at full rate in raster order in bursts of 32 tiles (32 and 28 per tile row) | The same rates as `perf_p010`. The specification states its targets for a P010 frame, and we hold the 8-bit frame to them as well |
| `raw_mode_flip` | Raw reference records (5 or 6 sectors, lengths of 32 x d) whose two header mode bits are flipped to compressed with the parity kept, eight tiles per job, read through the miss buffer below 4-row and 2-row windows and from the ring, at 8 and 10 bits with concealment and with SLVERR | A header fault for each tile, and concealment (or SLVERR) on every beat of it |
| `write_timeout_change` | A 2x2 job with a write timeout of 500 whose first record writes are answered 3,960 cycles after their address, so that every record is written again, then an 8x4 job with a write timeout of 100 armed behind it, whose writes DRAM answers at once while the old answers are still due | No write on an ID that owes a write of the first job, every header after its own data's OKAY, one recovered `write_timeout` record per tile of the first job, both DRAM images |
| `write_timeout_drop` | The same with the first record writes never answered | As above |
| `abort_retry_wait` | An 8-bit frame 16 tiles wide written in whole tile rows while DRAM takes a write address about one cycle in a hundred, so that record writes queue in the block. The first record write of luma tile 0/4 gets SLVERR and `CTRL.abort` is written so that its access completes two cycles after the response, then a normal job | No record write of the tile after the abort access and only one in all, its records with cause 9 recovered and then not recovered, no other fault, its header invalid, and the abort checks below. A retry already presented at the abort access fails the test as a missed timing, because that case is `abort_retry_presented`'s |
| `abort_retry_presented` | Three 8-bit jobs, each writing whole tile rows up to a failed tile, which is the last one written and gets SLVERR on its first record write. DRAM takes every other write address one cycle after it is presented and holds AWREADY low for the tile's retry, `CTRL.abort` is written while the retry waits there, and AWREADY rises 20 cycles after the access. The retry is answered 3,000 cycles after its data, with OKAY in the first job and with SLVERR in the second, and never in the third, so that it ends after every other DRAM access of the job. Then a normal job | The retry completes its handshake with the model's record and no other write of the tile follows. Records with cause 9 recovered, then nothing after the OKAY, cause 9 not recovered after the SLVERR and cause 10 not recovered after the timeout. The header is the model's after the OKAY and invalid otherwise. With the interrupt masked to `abort_done`, `irq` rises after the retry's response, or at least one write timeout after its address when there is none. The test fails as a missed timing if another DRAM access is still open when the retry ends. The abort checks below |
| `campaign_ci` | 300 injected faults over 8 jobs (see Fault campaign) | Every fault record, the read data of every reference tile, the target images, `FAULT_COUNT`, `STALE_COUNT` |
| `detection_ci` | 1,000 corruptions of 4 to 16 record bits over 7 jobs | The same, and the detection figure |
| `campaign`, `detection` | The full runs of `make campaign`: 5,000 faults over 125 jobs and 10,000 trials over 70 jobs | As above |

Every test also checks the ID register, the active copy of each descriptor,
`JOB_COUNT`, an idle `STATUS` at the end, an empty fault log and the error
counters. Every fault record must match one that the case expects (tile,
frame tag, cause and, where given, the recovered flag), and every expected
record must be logged. No job may complete while the codec still holds a
write of its frame that it has not presented, except the repeat of a
rejected tile.

## Case descriptions

A case in `dv/tests/cases/<test>.json` names the traffic settings and a list of
jobs. Each job gives its frame (lavfi source, size, depth, frame index), its
target tag and buffer set, its reference (`previous` reads the frame the job
before wrote, anything else reads a frame that the model preloads), its window
and ring settings, the read pattern (`none`, `raster`, `plane`, `motion`,
`single`, `hits`) and the figures it must meet. `make_case.py` turns it into
`case.txt`, which the testbench reads.

A job can also carry a directed part, which `make_case.py` turns into an
explicit write plan and the matching expected DRAM image, both from the
model:

| Key | Meaning |
| --- | --- |
| `frame_parity` | The job's parity, by default the job index modulo 2 |
| `edits` | Changes to the generated write order: `rewrite` (a tile written again, from the second frame), `partial` (a tile written alone with a missing strobe, then again), `reject` (a burst of n tiles whose last tile misses a strobe), `gap` (the last tile alone after a number of idle cycles) and `repeat_last` (the last tile rejected, then repeated once every write is answered, after an optional gap) |
| `alternate_index` | Source frame of the second content used by `rewrite` |
| `dram_rules` | Response and latency of chosen record writes (`W`, target slot) or record reads (`R`, reference slot). A negative response drops the transaction |
| `faults` | Expected fault records as plane, row, first and last column, cause and recovered flag (-1 for either). Rejected bursts add their `partial_write` record themselves |
| `conceal_tiles` | Reference tiles that read back as the concealment values |
| `check_write_counts` | Compare the number of record writes per slot with the plan |
| `corrupt` | Changes to the preloaded reference, each `[kind, plane, row, col]`: `crc`, `length` (two prefix length bits, or a prefix that fits no mode with `"illegal"`), `header_swap` with `"mode"` or `"sectors"` (two flipped bits that keep the parity), `raw_mode` (both mode bits of a raw record's header, so that it reads as compressed), `header_parity`, `header_reserved`, `header_tag`, `header_invalid` and `header_mismatch`. The model picks the bits, moves to the next column when a tile's record does not allow the change, and adds the expected fault and the concealed read |
| `read_plan` | Explicit read bursts `[plane, row, col, tiles, wait_before, wait_idle]`, with `["raster", skipped tiles]` for whole rows in raster order; used with `read_pattern` `plan` |

A DRAM rule can also name a header row read (`RH`), the header line of a
miss header read or a header line write (`RM`, `WH`) or a read to send twice
(`E`, see `stale_response`), and `nth` 0 matches every access. The latency
of a `W` rule counts from the write's last data beat and that of a `WA` rule
from its address handshake. A `WA` latency must stay below eight write
timeouts of its job. A `WT` rule
holds a late write response on a target slot: the slot's nth record write is
answered with the rule's response at the rule's latency after its address. The
latency must lie above two write timeouts and at most seven, inside the eight
write timeouts within which DRAM answers a write or never (see "DRAM accesses"
in the interface document), and a case with a latency outside that range
fails. If the held write's ID is issued again first, the held response goes
out 40 cycles after that write's data. The trapped tile must log a recovered
`write_timeout` record, which the case does not list. A rule with
`expect` adds the fault it causes (every tile of the row for `RH`, of the
header line for `RM`) and conceals the read tiles. With `conceal_slverr` the
concealed tiles are expected with SLVERR on every beat.

| Key | Meaning |
| --- | --- |
| `read_steps` | An explicit read plan (read pattern `plan`): `["rows", plane, first, last, wait]`, `["raster", wait]` (every row in raster order, in bursts of at most `read_burst_max` tiles), `["tile", plane, row, col, tiles, wait, idle]` and `["pause", cycles]` |
| `check_hit_latency` | Worst and 99th percentile first-beat latency of the reads that the tiering model knows are ring hits. A tile counts when its fill was issued at least 600 cycles before the read and no record read of it falls between then and the read's first beat, because a miss read of a tile below the window can look like its fill in the trace |
| `settle_expect` | Tiles `[plane, row, col]` whose first request must be followed by a codec pause long enough for the tiering check's pause rule. The check fails when the pause is too short, and it also asks that the header row of every row of the filled window prefix has been read by the end of the pause |
| `fill_end_reads` | Reads timed against a fill's end, each `[plane, row, col, offset]` (see below) |
| `fill_end_quiet` | Hold the job's other reads until every timed read has returned |
| `min_merged` | Least growth of `TILES_MERGED` over the job |
| `exact_writes` | Set to false when write IDs may be reused while a response is held, so that some writes of the job time out and are written again, and the sectors of its record writes are not compared with the model's records |
| `verify_limit` | Most verify reads of one tile in the job that the trace check accepts, 0 (the default) for one per request of the tile |

A case with `scenario` runs a directed sequence from `bdn_tb_directed.svh`
instead of the plain job loop (`abort`, `abort_switch`, `registers`,
`counters`, `backlog`, `stale`, `parity`, `shadow_rewrite`, `log_race`, and in
`bdn_tb_extra.svh` `once_irq`, `apb_reset` and `ecc_sweep`, and in
`bdn_tb_verify_fill.svh` `verify_fill`, whose numbers are the offsets of the
reads after each fill's last beat, in `bdn_tb_verify_ahead.svh`
`verify_ahead`, whose numbers are the waits before the first later read, in
`bdn_tb_port_defects.svh` `abort_retry_wait`, whose numbers are the plane, row
and column of the failed tile, and `abort_retry_presented`, whose number is
the delay from the `CTRL.abort` access to the retry's AWREADY, in
`bdn_tb_abort_sweep.svh` `abort_sweep`, whose numbers are the first and last
offset of the abort from the arm, and `arm_first_cycle`, and in
`bdn_tb_abort_takeover.svh` `abort_takeover`, whose numbers are the first and
last offset of the abort from the completion, and in `bdn_tb_abort_armed.svh`
`abort_armed`), with `scenario_args` as its numbers.

The abort checks are: the reads outstanding at the abort return each tile
whole with OKAY or as concealment with SLVERR, a read and a write presented
after the abort get SLVERR, `abort_done` is raised and `STATUS` is idle, no
DRAM access issued before the abort is still inside its timeout when
`abort_done` is raised, no access is issued after it, every response the
DRAM model holds is taken, and the next job runs and matches the model. The
DRAM model also watches the APB port for the `CTRL.abort` access (PSEL,
PENABLE and PREADY high). From that cycle until the next `CTRL.arm` access
only an ARVALID, or the AWVALID of a write retry, that was already up in the
cycle of the abort access may complete its handshake, and any AR or retry
presented later fails the test. The block drops an arm written while the
abort runs, so `abort_armed` keeps the window open across that arm
(`keep_window` in the DRAM model). A DRAM write counts as a retry, record or
header line alike, when it repeats the address, length, data and strobes of
the newest earlier write of its address and that write had no OKAY within the
write timeout before the repeat was presented. The check runs in every test
that writes `CTRL.abort`.

`expect_stale` at the top of a case gives the expected `STALE_COUNT`, and
`counters` (on unless set to false) reads and checks the bandwidth and tile
counters at each job end. A
missing strobe is placed in the last beat of its tile. A rejected tile's
header must read as invalid (mode zero, even parity) and its slot is not
compared, because the records of a rejected burst may reach DRAM before the
invalidation.

## Fault campaign

A case with a `campaign` block instead of a job list is built by
`dv/scripts/make_campaign.py` and run by the `bdn_tb_campaign` class. Each job
writes a 256x64 target frame (8-bit, 8-bit and 10-bit in turn) and reads its
whole preloaded reference frame once, in raster order. The reads start 7,000
cycles after the job, and the windows hold the whole frame, so every tile has
been filled or is in flight when the codec asks for it and no read goes
through the miss buffer. This keeps the outcome of a one-time fault (an error
response, say) independent of timing. The read and write timeouts are 2,000
cycles, and the concealment values and `conceal_slverr` are drawn per job.

Faults are drawn at fixed seeds, at most one per reference tile and one per
target tile and job. The expected cause comes from the model
(`logged_cause` in `dv/model/bdn_model/dram.py` for corrupt images, the cause
list of the interface document for the rest).

| Kind | Injection | Expected record |
| --- | --- | --- |
| `record_flip` | 1 to 3 bits of the record's sectors flipped in the reference image | The model's cause (1, or 2 or 3 after the verify read) |
| `header_flip` | 1 to 3 header bits flipped | The model's cause (3 or 4) |
| `header_corrupt` | Header of another frame, a cleared header or a random value | The model's cause |
| `read_error` | SLVERR or DECERR on the record read | 7 |
| `read_drop` | Record read never answered | 6 |
| `read_late` | Record read answered 1.2 to 1.8 or 2.2 to 2.8 timeout periods after its address, so before or after its tracker may be reused | 6, and one stale response |
| `header_row` | Header row read answered with an error, dropped or late | 8 for every tile of the row |
| `verify_fail` | Two header bits flipped into a valid header that disagrees with the prefix, and the verify read answered with an error or dropped | 2 |
| `ecc_double` | Two bits of the record's first ring word flipped through the RAM model's `test_flip` once the fill has landed. The codec's read of the tile is held until then | 5 |
| `write_error`, `write_drop`, `write_late` | First attempt of a record write answered with an error, dropped, or answered after 1.3 to 1.7 write timeouts | 9 or 10, recovered |
| `write_fail` | Both attempts of a record write fail | Two records, the second not recovered, and an invalid header |
| `header_write_error`, `header_write_drop`, `header_write_fail` | The first write of a header line, or the first two, fail. In half of them the line is in the last tile row of its plane, whose lines often go out in parts, and the first record write of a later tile of the line fails too (error response or none) | 11 at the first tile that the failed write carries, one record per failed write (see the DRAM model), and 9 or 10 recovered for the record write |

Every fault record must match an expected one by tile, tag, cause and, for
write faults, the recovered flag, and every expected record must arrive. The
fault log is drained on the interrupt throughout, so `FAULT_OVERFLOW` must
stay zero. `FAULT_COUNT` must match the records per cause, `STALE_COUNT` the
number of late read responses and `ECC_CORRECTED` zero. Every reference tile
must read back as the model's data, or as the concealment values (with SLVERR
on every beat when `conceal_slverr` is set) if it was faulted, and every
target image must match the model, with an invalid header for a tile whose
write failed twice. Every error names the fault that was placed on its tile.
The run ends with `RESULT campaign` and the number of faults placed.

In a detection case (`"mode": "detection"`) 144 of the 192 reference records
of each job get 4 to 16 flipped bits at random positions across their
sectors. A trial counts as detected when its tile logged cause 1 or 2 and
read back as the concealment values. Every miss is printed with its tile and
bits, and the run ends with `RESULT detection`.

The `campaign` block of a case holds `mode` (`faults` or `detection`),
`faults` or `trials`, `per_job`, `width`, `height`, `depths`, `sources`,
`timeouts` and `read_delay`.

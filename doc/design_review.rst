Design review
=============

The architecture was reviewed twice before and during the RTL work by
reviewers who had only the requirements and the plan. Each finding below is a
case that breaks the plan as it stood, the fix that went into the design or
the documents, and the test or run that covers it. Test names are the case
files in ``dv/tests/cases`` (top level, run by ``make test``), the unit bench
runs in ``dv/unit``, the Murphi models in ``dv/formal/murphi`` and the proofs in
``dv/formal``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The codec starts frame N+1 right after the last write response of
       frame N, while frame N still drains. Its accesses are served by the old
       job.
     - High
     - Once every tile of the frame has been written, accesses of the next
       frame are held until the next job is active, or answered with SLVERR
       when none is armed. The frame parity bit (S1) now tells the two frames
       apart.
     - ``frame_end``, ``parity_repeat``, the aperture bench (a frame filled
       with and without a job armed behind it)
   * - R2
     - A job switch empties the ring while a fill of the old job is still in
       flight, and the late fill lands on a tile of the new job.
     - High
     - A job completes only when every DRAM read has ended. Trackers keep
       their generation across the switch, and stale data is dropped.
     - ``job_switch_late``, fetch bench ``jobs_s5`` and ``lost_s7``,
       ``read_protocol.m``
   * - R3
     - Counting writes ends a job early when a tile is written twice, and never
       when a rejected tile is not repeated.
     - High
     - A bitmap of written or rejected tiles, cleared at job start, counts
       distinct tiles.
     - ``rewrite_tiles``
   * - R4
     - Reset of the block alone leaves the codec, the interconnect and DRAM in
       the middle of bursts.
     - High
     - The block's reset is the reset of both AXI ports and the APB port, and
       the partners are reset with it. PREADY and every valid output are low in
       reset.
     - ``reset_traffic``, the reset runs of the compressor, decompressor and
       write engine benches
   * - R5
     - A write error that the retry recovers leaves no trace in the fault log.
     - Medium
     - Every write error and timeout is logged when seen, with a recovered
       flag, and a second record follows when the retry fails.
     - ``late_write_response``, write engine bench ``errors_s3``, ``drops_s4``
       and ``late_s7``
   * - R6
     - A header with two flipped bits passes parity and looks like a record
       whose length field is corrupt, so the wrong cause is logged.
     - Medium
     - A record that disagrees with its header is read once more with the
       sector count its prefix implies, and the CRC over that read decides
       the cause.
     - ``verify_read`` and ``verify_window`` (top level, expected causes from
       the model's ``logged_cause``), decompressor bench ``faults8`` and
       ``faults10`` (the verify request), verify bench (the cause)
   * - R7
     - A read that starts late in a tile cannot return its first beat within
       24 cycles.
     - High
     - Reads, like writes, cover whole tiles, so every accepted read starts at
       beat 0 of a tile.
     - ``latency``, the aperture bench (illegal reads get SLVERR)
   * - R8
     - Reading one tile in four row-sized requests decodes it four times and
       queues the last request past 40 cycles.
     - Medium
     - Reads cover whole tiles, and a request for the tile a decompressor has
       just been given shares that decode.
     - Decompressor bench (shared dispatches), fetch bench (shared counts),
       ``readback_hits``
   * - R9
     - With eight miss entries and one window for both planes, a codec that
       reads all of luma before chroma gets about 6.3 samples per clock.
     - High
     - Each plane has its own window and ring region, and the miss buffer has
       16 entries.
     - ``perf_p010`` (planes interleaved), ``perf_p010_plane`` (plane order),
       run by ``make perf``
   * - R10
     - Two codewords per clock through one bit-pointer loop do not close at
       2.5 ns.
     - Medium
     - Both unary parts of a pair come before both remainders, so one scan
       finds both quotients, and each parser keeps a pre-aligned window.
     - ``make synth`` with ``UNIT=bdn_decompressor_parser``
   * - R11
     - The generation bit alone cannot tell two stale responses of one tracker
       apart.
     - Low
     - A timed-out tracker stays out of use until its late data arrives or one
       more timeout period passes, and the position-seeded CRC and the header's
       frame tag catch any response that still reaches the wrong read.
     - ``read_protocol.m``, fetch bench ``lost_s7`` and ``ring_lost_s16``,
       ``job_switch_late``, ``stale_response``, read-end proof, fetch bench
       ``echo_s22`` and ``ring_echo_s23``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The last tile of frame N is rejected, which fills the bitmap. The
       codec's correct repeat is held, then accepted into frame N+1, which
       then completes one tile early, and every later frame slips by one tile
       with no fault logged.
     - High
     - Address bit 25 carries the frame parity. An access of the active job's
       parity is served even after the bitmap is full, so the repeat repairs
       frame N. An access of the other parity is held only once the frame is
       complete, and one that arrives after its own frame completed gets
       SLVERR, never a place in the next frame.
     - ``parity_repeat``, the aperture bench (parity cases)
   * - S2
     - A write response that arrives after its timeout is taken as the retry's
       response, the record entry is reused, and the retry's response then
       acknowledges another tile's data.
     - High
     - Each write ID counts the writes still owed a response, and a response
       is taken for a write only when it is the only write owed on its ID. A
       new write takes an ID with nothing owed, and an ID returns to the pool
       no earlier than eight write timeouts of the job that issued its newest
       write, the bound within which DRAM must answer. An entry is not reused
       until every attempt has answered or one more timeout period has
       passed.
     - ``late_write_response``, ``late_write_reuse``, write engine bench
       ``late_s7``, ``held_reuse_s15``, ``drops_many_s16``,
       ``late_reuse_s21``, full proof of the write engine
   * - S3
     - A verify read ends after the window has moved on and its row slot holds
       a new row, so the fault mark lands on a good tile.
     - Medium
     - A fault mark carries the full tile row and is dropped when the slot no
       longer holds that row. The marks of the decompressors and of the
       verify reads follow this rule.
     - Fetch bench ``verify_s17`` and ``ring_verify_s18``. The top-level test
       is planned in the verification document.
   * - S4
     - Tiles of a rejected burst that were complete reach the compressor, and
       their valid headers land in DRAM after the invalid ones.
     - High
     - Invalidations travel in order behind the tile's records, wait for the
       tile's earlier write, and a header line is not written again while an
       earlier write of the same line is unanswered.
     - ``rejected_burst``
   * - S5
     - The codec skips a run of rows (after an intra refresh) and reads below
       the window. Only reads inside the window advance it, so it is stranded
       and every later read misses.
     - Medium
     - After four reads of a plane below its window with none inside it, the
       window moves so that the last of them sits at the trailing distance,
       and the skipped rows retire through the normal markers.
     - Ring bench ``test_window_skip`` and ``test_window_random``, fetch bench
       ``skip_s8`` and ``ring_skip_s12``

Code review
-----------

A review of the landed RTL looked for fault records that are lost, logged
twice or reordered, and for waits without a bound. Later work added the last
two rows.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Job control holds fault records off for thousands of cycles and the
       window reuses a row slot. The header faults still owed for the old row
       are dropped.
     - High
     - The header manager keeps header faults in a table with one word per
       tile row of the frame, sized for every tile faulted while the fault
       port is held for a whole job, and logs each tile from it once.
     - Write engine bench ``cache_backlog_s4`` and ``cache_row_sweep_s7``,
       ``fault_backlog``
   * - C2
     - The four-entry miss header buffer replaces an entry whose faults are
       still owed, and they are lost. A beat fetched again is logged a second
       time.
     - High
     - The same fault table, and job control logs a reference tile at most
       once per job whatever its cause.
     - Write engine bench ``cache_miss_replace_s5`` and
       ``cache_miss_refetch_s6``, ``fault_misses``, ``fault_backlog``, the
       aperture bench (filter cases)
   * - C3
     - A fault record reaches a full log in the cycle that an APB read pops
       an entry, and it is dropped as an overflow.
     - Medium
     - The pop frees a place, so the record is stored.
     - The aperture bench (pop placed two cycles either side of the
       record's arrival)
   * - C4
     - After an abort drain, late data of reads that had already ended by
       timeout arrives and pulls the fetch engine's idle low again, so the
       job looks busy after the drain.
     - High
     - Stale beats no longer count as work, and every read still ends once.
     - Fetch bench ``abort_s6`` and the abort sweep of 48 seeds in both the
       normal and the coverage build, ``abort_reads``, ``abort_switch``,
       ``abort_timeouts``
   * - C5
     - A second copy of a response of the current generation arrives for a
       tracker that was reused and has not yet issued its read.
     - High
     - The response is dropped and counted as stale.
     - Fetch bench ``replay_s17`` and ``ring_replay_s18``,
       ``stale_response``
   * - C6
     - A length fault of one tile is logged after a CRC fault of the next.
     - Low
     - None. The interface document states that records of different tiles
       may reach the log in any order, and the testbench matches records as a
       set.
     - Every top-level test's fault check
   * - C7
     - A retire marker holds the head of the dispatch queue while hundreds
       of skipped rows are freed one per cycle, and ring hits wait behind it.
     - Medium
     - A marker waits beside the dispatch queue for the loads queued ahead
       of it, and the rows are freed while dispatch goes on.
     - Fetch bench ``tall_s19``, ``ring_tall_s20`` and ``ring_tall_s21``,
       ring bench ``test_free_under_load``, ``intra_skip``
   * - C8
     - The whole-block synthesis failed by 1,393 ps on a path from a ring
       load through the fill end and the fetch engine's index write into the
       row slot tags of every slot.
     - High
     - The ring index takes the prefetcher's walk into the row slots one
       cycle after its index write and forwards it to the lookup.
     - ``make synth`` (see the README), ring and fetch benches
   * - C9
     - A plane whose region is full holds the head of the prefetcher's one
       lookup result queue and its lookup credits, so the other plane's walk
       and header rows stop while the codec pauses.
     - Medium
     - Each plane has its own credits and result queue. Results leave in walk
       order, and a plane whose head finds its region full gives way.
     - ``region_full``, ``pause_header_row``, fetch bench ``pause_luma_s22``
       to ``ring_pause_chroma_s25``
   * - C10
     - A stale burst of one generation overwrites the other generation's drop
       flag, a copy right behind a read's last beat is taken while the tracker
       still waits for it, and a read's own burst paused across its timeout
       is taken by a later read of the tracker.
     - High
     - The tracker port takes beats for a read only from its AR to its last
       beat or expiry, with a drop flag per generation, and a burst still in
       progress at the timeout sets its flag.
     - Read-end proof in ``make formal``, fetch bench ``echo_s22``,
       ``ring_echo_s23``
   * - C11
     - A write response that comes back after its entry and ID were reused is
       taken as the new write's OKAY (``late_write_reuse``), and with an ID
       pool a write on a shared ID has its response taken by an older attempt
       that still waits on the ID.
     - High
     - See S2. A response counts only when its ID owes exactly one write and
       no later write shares the ID.
     - Full proof of the write engine, write engine bench ``held_reuse_s15``,
       ``flood_s17``, ``late_write_reuse``
   * - C12
     - After an abort, miss entries and a waiting prefetch fill still issue
       their reads as trackers free up, hundreds of cycles later.
     - Medium
     - During an abort no miss entry starts a read or a lookup, the entries
       that still need one fail and their requests are concealed, and the
       waiting fill is dropped.
     - ``abort_reads``, fetch bench ``abort_full_s26``, ``ring_abort_full_s27``
   * - C13
     - The second whole-block synthesis fails by 1,219 ps from a ring load
       through the fill ready and the fetch engine's index write into the
       ring index's write forwarding.
     - High
     - The fill ready is the room of a fill queue in front of the banks, and
       the index write port leaves a register in the fetch engine, so the
       forwarding compares registered writes only. The review of that change
       is below (F1 to F6).
     - ``make synth`` (``UNIT=bdn_fbc``, +454 ps after ``repair_design``)

Review of the fill path change
------------------------------

The change that takes the fill ready from the ring's fill queue and drives the
index write port from a register (C13) was reviewed before it was built, by a
reviewer who had only the requirements, the architecture, the interface
document and the plan of the change. The Murphi model of the lookup pipeline
was rewritten to the plan at the same time and found F1 and F2 as well. The
model was then aligned with the RTL as built, and it found F6. F4 was fixed
later, and the model follows that fix.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A data fill end waits for the ring's written pulse behind two timeout
       ends. The next data fill's pulse arrives while a timeout end is at the
       head and is dropped, so that fill never leaves the queue, its tile
       stays in flight and the requests merged onto it hang.
     - High
     - Pulses that arrive while a timeout end is at the head are counted, and
       a data fill end leaves on a pulse or a counted one.
     - Fetch bench ``burst_pulse_k1`` to ``k5`` (a planted copy without the
       count hangs at k1 and k2), ``make model`` (lookup pipeline)
   * - F2
     - Timeout ends carry no word, so the ring's queue does not bound them.
       Several fills that time out back to back queue behind a data end that
       waits for its pulse, and a fill end is lost when the queue is full.
     - High
     - A data end leaves at most four cycles after it is pushed, and at most
       one end is pushed per cycle, so four entries hold every case, with a
       push into a full queue only in the cycle its head leaves. The checker
       asserts exactly that.
     - Fetch bench ``burst_full_n3``, ``n4``, ``n6`` (a planted copy with
       three entries loses ends), ``make model``
   * - F3
     - A verify mark of a tile is taken while the tile's fill end waits for
       its pulse. The mark writes FAULTED, and the fill end then writes
       PRESENT over it, so later reads decode the faulted record again.
     - Medium
     - A mark or verify mark waits while a fill end of its tile is in the
       tracker's event register or the fill end queue.
     - Fetch bench ``sweep_mark_*`` and ``sweep_verify_*``, ``make model``
   * - F4
     - A verify mark that arrives while the tile's fill is still in a
       tracker, before its last beat, is overwritten by the fill end. The
       design before the change did the same. It needs a miss of the tile
       decoded while its prefetch fill is in flight.
     - Low
     - The fill takes the mark along. Every mark written to the index is
       also copied into a register of its own, and the prefetcher's read
       stage, the trackers and the event register compare it with their fill.
       A match sets a flag that the fill end carries, and the fill end then
       writes the tile faulted with the mark's cause. The checker's
       ``mark_kept_by_fill_end`` asserts that no fill end writes a marked
       tile present within the job. A verify mark of a tile that the
       prefetcher had not walked yet was still lost. The prefetcher now holds
       such a mark until the walk writes the tile and then sends it with the
       fill (``mark_held_by_walk``).
     - Fetch bench ``flight_model_k*`` and ``flight_real_k*``, where the
       fill's last beat is taken from 5 cycles before the verify mark to 36
       cycles after it, and ``flight_stage_d*`` and ``ring_flight_stage_d*``
       (the fill waiting for a tracker). Every case with the last beat in the
       mark's cycle or later, and every stage case, failed before the fix.
       Planted copies, each without one of the event register's compare, the
       forward into the event that the tracker loads, the read stage's
       compare and the read stage's forward into its request, fail only the
       cases meant for that step. ``make model`` (lookup pipeline), and
       the top-level ``verify_fill``. The held marks are covered by the
       fetch bench's ``ahead_row_*`` and ``ahead_col_*``, which failed before
       that change, and a planted copy that loses the held mark fails both
       (ring model) on ``mark_kept_by_fill_end``
   * - F5
     - If only the ring's own registered copy of the write were compared, a
       lookup that reads the index in the cycle before the write would be
       queued as a merge in the cycle of the fill done, which does not catch
       an entry pushed in that cycle, and it would wait forever.
     - Low
     - Both compares stay: the write port, now a flop, and the ring's stage 1
       copy of it.
     - Fetch bench ``sweep_plain_*`` (lookups from three cycles before to two
       after the index write), ``fill_end_reads``, ``make model``
   * - F6
     - The checker's ``fill_end_room`` wanted a free tail slot before every
       push, but a push into the full queue in the cycle its head leaves is
       reachable and correct.
     - Low
     - The assertion allows a push into the slot that the head leaves in the
       same cycle.
     - Fetch bench ``burst_full_n3``, ``n4``, ``n6``, ``make model``

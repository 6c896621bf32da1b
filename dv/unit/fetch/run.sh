#!/usr/bin/env bash
# Build and run the fetch engine smoke bench

set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD:-$root/build}/fetch
export TMPDIR=${TMPDIR:-/tmp}

mkdir -p "$build"
cd "$root"

verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -j "$(nproc)" --output-split 4000 --output-split-cfuncs 500 -Mdir "$build/obj" -o bdn_fetch_tb ${VERILATOR_COVERAGE_FLAGS:-} \
  --top-module bdn_fetch_tb \
  rtl/bdn_pkg.sv \
  rtl/units/bdn_fetch_pkg.sv \
  rtl/lib/bdn_fifo.sv \
  rtl/lib/bdn_skid.sv \
  rtl/lib/bdn_ram_1r1w.sv \
  rtl/lib/bdn_ram_sp.sv \
  rtl/units/bdn_ring_bank.sv \
  rtl/units/bdn_ring_alloc.sv \
  rtl/units/bdn_ring_index.sv \
  rtl/units/bdn_ring_load.sv \
  rtl/units/bdn_ring.sv \
  rtl/check/bdn_ring_check.sv \
  rtl/units/bdn_fetch_tracker.sv \
  rtl/units/bdn_fetch_prefetch.sv \
  rtl/units/bdn_fetch_lookup.sv \
  rtl/units/bdn_fetch_dispatch.sv \
  rtl/units/bdn_fetch_miss.sv \
  rtl/units/bdn_fetch_verify.sv \
  rtl/units/bdn_fetch.sv \
  rtl/check/bdn_fetch_check.sv \
  dv/unit/fetch/bdn_fetch_tb.sv \
  >"$build/build.log" 2>&1 || { tail -40 "$build/build.log"; exit 3; }

verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -j "$(nproc)" -Mdir "$build/obj_lines" -o bdn_miss_lines_tb ${VERILATOR_COVERAGE_FLAGS:-} \
  --top-module bdn_miss_lines_tb \
  rtl/bdn_pkg.sv \
  rtl/units/bdn_fetch_pkg.sv \
  rtl/lib/bdn_fifo.sv \
  rtl/lib/bdn_skid.sv \
  rtl/lib/bdn_ram_1r1w.sv \
  rtl/units/bdn_fetch_tracker.sv \
  rtl/units/bdn_fetch_miss.sv \
  rtl/units/bdn_header_cache.sv \
  dv/unit/fetch/bdn_miss_lines_tb.sv \
  >"$build/build_lines.log" 2>&1 || { tail -40 "$build/build_lines.log"; exit 3; }

verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -j "$(nproc)" -Mdir "$build/obj_row_fail" -o bdn_miss_row_fail_tb ${VERILATOR_COVERAGE_FLAGS:-} \
  --top-module bdn_miss_row_fail_tb \
  rtl/bdn_pkg.sv \
  rtl/units/bdn_fetch_pkg.sv \
  rtl/lib/bdn_fifo.sv \
  rtl/lib/bdn_skid.sv \
  rtl/lib/bdn_ram_1r1w.sv \
  rtl/units/bdn_fetch_tracker.sv \
  rtl/units/bdn_fetch_miss.sv \
  rtl/units/bdn_header_cache.sv \
  dv/unit/fetch/bdn_miss_row_fail_tb.sv \
  >"$build/build_row_fail.log" 2>&1 || { tail -40 "$build/build_row_fail.log"; exit 3; }

verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -j "$(nproc)" -Mdir "$build/obj_held" -o bdn_miss_held_tb ${VERILATOR_COVERAGE_FLAGS:-} \
  --top-module bdn_miss_held_tb \
  rtl/bdn_pkg.sv \
  rtl/units/bdn_fetch_pkg.sv \
  rtl/lib/bdn_fifo.sv \
  rtl/lib/bdn_skid.sv \
  rtl/lib/bdn_ram_1r1w.sv \
  rtl/units/bdn_fetch_tracker.sv \
  rtl/units/bdn_fetch_miss.sv \
  rtl/units/bdn_header_cache.sv \
  dv/unit/fetch/bdn_miss_held_tb.sv \
  >"$build/build_held.log" 2>&1 || { tail -40 "$build/build_held.log"; exit 3; }

sim=$build/obj/bdn_fetch_tb
failed=0

run() {
  local name=$1
  shift
  if "$sim" "$@" ${VERILATOR_COVERAGE_FLAGS:+"+verilator+coverage+file+$build/$name.coverage.dat"} \
    >"$build/$name.log" 2>&1 && grep -q '^PASS' "$build/$name.log"; then
    echo "pass  $name: $(grep -E '^(dispatches|abort|verify|pause|lines)' "$build/$name.log" | tr '\n' ' ')"
  else
    echo "FAIL  $name (see $build/$name.log)"
    failed=1
    [[ -z ${STOP_ON_FAIL:-} ]] || exit 1
  fi
}

# Misses on distinct header lines. Twelve line beats arrive back to back
# while fresh misses take the header lookup port ahead of their entries.
fetch_sim=$sim
sim=$build/obj_lines/bdn_miss_lines_tb
run miss_lines
# A miss looked up after its row's header row read failed, with the line
# beat of another miss of its line arriving while the lookup is in flight
sim=$build/obj_row_fail/bdn_miss_row_fail_tb
run miss_row_fail
# A second miss of a line looked up around the line's beat, so that its
# lookup holds the beat and uses it on an absent result. The line is clean,
# its read fails, or the second tile's header has another reference tag.
sim=$build/obj_held/bdn_miss_held_tb
run miss_held_good +line=good
run miss_held_error +line=error
run miss_held_tag +line=tag
sim=$fetch_sim

# Codec faster than DRAM, mostly misses
run busy_s1 +seed=1 +rate=60
run busy_s2 +seed=2 +rate=60
# Slow codec and a large ring, mostly hits, with a decompressor fault mark
run hits_s3 +seed=3 +rate=5 +luma_sectors=1024 +expect_mark
# Small luma region, prefetch waits for retirement
run region_s4 +seed=4 +rate=10
# Two jobs back to back
run jobs_s5 +seed=5 +rate=20 +jobs=2
# Dropped responses that never come back
run lost_s7 +seed=7 +rate=20 +lost
# Abort in the middle of the frame
run abort_s6 +seed=6 +rate=30 +abort_at=1500
# Intra rows in the middle, so both windows skip forward
run skip_s8 +seed=8 +rate=20 +skip
run skip_s9 +seed=9 +rate=5 +luma_sectors=1024 +skip
# The ring RTL in place of the ring model
run ring_s10 +seed=10 +rate=20 +real_ring
run ring_hits_s11 +seed=11 +rate=5 +luma_sectors=1024 +real_ring
run ring_skip_s12 +seed=12 +rate=20 +skip +real_ring
run ring_skip_s13 +seed=13 +rate=5 +luma_sectors=1024 +skip +real_ring
run ring_jobs_s14 +seed=14 +rate=20 +jobs=2 +skip +real_ring
run ring_abort_s15 +seed=15 +rate=30 +abort_at=1500 +real_ring
# Abort with every tracker busy and misses and fills waiting for one
run abort_full_s26 +seed=26 +rate=60 +abort_at=1500 +latency=400 +expect_waiting
run ring_abort_full_s27 +seed=27 +rate=60 +abort_at=1500 +latency=400 +expect_waiting +real_ring
run ring_lost_s16 +seed=16 +rate=20 +lost +real_ring
# Duplicated responses of the current generation to reused trackers that
# have not issued their read yet
run replay_s17 +seed=17 +rate=30 +replay=40
run ring_replay_s18 +seed=18 +rate=10 +replay=40 +real_ring +luma_sectors=1024
run replay_open_s19 +seed=19 +rate=30 +replay=40 +replay_open
# Duplicates just behind their original, whose later beats arrive after the
# tracker's next read of the same ID and generation is issued
run echo_s22 +seed=22 +rate=30 +echo=60
run ring_echo_s23 +seed=23 +rate=10 +echo=60 +real_ring +luma_sectors=1024
# Luma skips 296 rows of a tall frame while chroma hits go on
run tall_s19 +seed=19 +rate=20 +tall
run ring_tall_s20 +seed=20 +rate=20 +tall +real_ring +luma_sectors=1024
run ring_tall_s21 +seed=21 +rate=60 +tall +real_ring
# Codec pauses with one region full, while the other plane's window must be
# read whole
run pause_luma_s22 +seed=22 +rate=20 +pause +luma_sectors=16
run pause_chroma_s23 +seed=23 +rate=20 +pause +luma_sectors=8136
run ring_pause_luma_s24 +seed=24 +rate=20 +pause +luma_sectors=16 +real_ring
run ring_pause_chroma_s25 +seed=25 +rate=20 +pause +luma_sectors=8136 +real_ring

# Abort sweep. Reads near their timeout, the abort at a different point of
# the frame on each seed, the ring RTL on odd seeds
swept=0
full=0
for seed in $(seq 100 147); do
  args="+seed=$seed +rate=$((10 + seed * 13 % 60)) +abort_at=$((400 + seed * 379 % 2600)) +edge"
  ((seed % 2)) && args="$args +real_ring"
  run "abort_edge_s$seed" $args >"$build/sweep.out"
  swept=$((swept + 1))
  grep -qE '^abort: outstanding fills [1-9][0-9]*, misses [1-9][0-9]*, header rows [1-9]' \
    "$build/abort_edge_s$seed.log" && full=$((full + 1))
  # One failing seed decides the run, and a hung design would take minutes
  # per seed
  if grep -v '^pass' "$build/sweep.out"; then
    echo "abort sweep stopped at its first failing seed"
    break
  fi
done
echo "abort sweep: $swept seeds, $full with fills, misses and header rows outstanding at the abort"
if [[ $full -eq 0 ]]; then
  echo "FAIL  abort sweep never aborted with all three read kinds outstanding"
  failed=1
fi

# Verify reads, some of them for a row that has retired before they are sent
run verify_s17 +seed=17 +rate=20 +verify
run ring_verify_s18 +seed=18 +rate=20 +verify +real_ring

# Fill end sweep. A demand lookup of a tile in each cycle from the one its
# fill's last beat is accepted (F) to two cycles past the index write (W),
# alone, with a decompressor fault mark and with a verify mark of the tile in
# the same cycle, on the ring model and on the ring RTL
for kind in plain mark verify; do
  for ring in model real; do
    offsets=""
    for k in 0 1 2 3 4 5 6; do
      args="+seed=$((30 + k)) +rate=20 +sweep=$k"
      [[ $kind != plain ]] && args="$args +sweep_$kind"
      [[ $ring == real ]] && args="$args +real_ring"
      run "sweep_${kind}_${ring}_k$k" $args
      offsets="$offsets $(sed -n 's/^sweep: .*(lookup \(-\?[0-9]*\) cycles from it).*/\1/p' \
        "$build/sweep_${kind}_${ring}_k$k.log")"
    done
    for offset in -3 -2 -1 0 1 2; do
      if [[ " $offsets " != *" $offset "* ]]; then
        echo "FAIL  sweep $kind on the $ring ring never looked up $offset cycles from the index write"
        failed=1
      fi
    done
  done
done

# Fill end bursts. D1's fill end, N timeouts back to back, then D2's fill end,
# with the ring model holding D1's last word as long as the ring may. With
# +burst_delay=K, D2's pulse comes K cycles after D1's, so that it arrives
# while T1 or T2 is at the head of the fill end queue, or later.
heads=""
for k in 1 2 3 4 5; do
  run "burst_pulse_k$k" +seed=$((60 + k)) +rate=20 +burst=2 +burst_delay=$k
  heads="$heads $(sed -n 's/^burst: .*(D2 pulse with \([A-Za-z0-9]*\) at the head).*/\1/p' \
    "$build/burst_pulse_k$k.log")"
done
for head in T1 T2; do
  if [[ " $heads " != *" $head "* ]]; then
    echo "FAIL  burst sweep never sent D2's pulse while $head was at the head"
    failed=1
  fi
done

# Three or more timeouts behind D1, so four fill ends are queued when the next
# one is pushed
for n in 3 4 6; do
  run "burst_full_n$n" +seed=$((70 + n)) +rate=20 +burst=$n
done

# Verify mark of a tile while its prefetch fill is in flight. The fill's last
# beat comes K cycles after the verify read's, so the mark is taken after the
# fill's last beat (it then waits for the fill end), in the cycle that beat is
# taken, or up to 36 cycles before it, on the ring model and on the ring RTL.
# With +flight_stage=D the mark comes while the fill waits for a tracker, and
# the fill leaves D cycles later, in the cycle the trackers see the mark (1) or
# after it (3).
for ring in model real; do
  offsets=""
  for k in 1 2 3 4 5 6 7 8 9 40; do
    args="+seed=$((80 + k)) +rate=20 +flight=$k"
    [[ $ring == real ]] && args="$args +real_ring"
    run "flight_${ring}_k$k" $args
    offsets="$offsets $(sed -n 's/^flight: .*last beat taken at M\([-+][0-9]*\);.*/\1/p' \
      "$build/flight_${ring}_k$k.log")"
  done
  for offset in +0 +1 +2 +3; do
    if [[ " $offsets " != *" $offset "* ]]; then
      echo "FAIL  flight on the $ring ring never took the fill's last beat at M$offset"
      failed=1
    fi
  done
  if [[ " $offsets " != *" -"* ]]; then
    echo "FAIL  flight on the $ring ring never took the mark after the fill's last beat"
    failed=1
  fi
done
for d in 1 3; do
  run "flight_stage_d$d" +seed=$((90 + d)) +rate=20 +flight_stage=$d
  run "ring_flight_stage_d$d" +seed=$((94 + d)) +rate=20 +flight_stage=$d +real_ring
done

# A miss line beat while a second miss of the line is looked up. DRAM answers
# the line read of tile 12/4 K cycles after the codec request of tile 12/5,
# whose header is invalid, is taken. The second tile then meets the beat
# before its lookup, held by its lookup in flight, at its lookup result or
# while it waits on the first read, on the ring model and on the ring RTL.
for ring in model real; do
  meets=""
  for k in 0 1 2 3 4 5; do
    args="+seed=$((50 + k)) +rate=20 +line_hold=$k"
    [[ $ring == real ]] && args="$args +real_ring"
    run "line_hold_${ring}_k$k" $args
    meets="$meets|$(sed -n 's/^lines: tile 12\/5 met the beat of its line \(.*\), line let go.*/\1/p' \
      "$build/line_hold_${ring}_k$k.log")"
  done
  for meet in "before its lookup" "held by its lookup in flight" "at its lookup result" \
    "waiting on the first read"; do
    if [[ "$meets|" != *"|$meet|"* ]]; then
      echo "FAIL  line hold on the $ring ring never met the line beat $meet"
      failed=1
    fi
  done
done

# Verify mark of a tile ahead of the prefetcher. The luma walk waits for region
# space while the codec misses a tile whose row has no row slot yet (row) or
# whose row is the one being walked (col), and the verify read ends before the
# walk reaches the tile.
for kind in row col; do
  run "ahead_${kind}_model" +seed=41 +rate=20 +ahead=$kind
  run "ahead_${kind}_real" +seed=42 +rate=20 +ahead=$kind +real_ring
done

exit $failed

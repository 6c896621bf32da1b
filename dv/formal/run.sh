#!/usr/bin/env bash
# Runs the SymbiYosys proofs, or those of the folders or folder/task pairs
# named as arguments, and prints one line per proof. FORMAL_SET=ci leaves out
# the proofs marked long, which take hours. Each proof takes a job slot, the
# longest first.
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/formal"
limit=${FORMAL_TIMEOUT:-240}
set_name=${FORMAL_SET:-all}
mkdir -p "$build"
cd "$root" || exit 1
export TMPDIR=/tmp
source dv/scripts/jobs.sh
slots_init

# Proof folder, sby task, what a pass means, the time limit in seconds where
# it differs from the default, and "long" for a proof left out of CI. The
# long proofs come first, so that they start at once and the short ones fill
# the other slots. The bounded proofs (bmc-N) hold for the first N cycles
# after reset only, and a cover task passes when every cover statement of its
# harness is reached. The round trip's bmc-26 takes in the whole of its one
# tile, which is decoded by cycle 19, and bmc-28 the same tile with up to two
# stall cycles. The units' round trip (units) decodes its tile by cycle 42,
# and its cover task (units_cover) looks for the decode at step 42 only.
# The runs with holds (units_hold) and with two tiles (units_two) stop short
# of the decode, at the depth that abc bmc3 passes in about 20 minutes. The
# decompressor's dispatch bound (decompressor_unit bound) is bounded as well.
proofs=(
  "codec_roundtrip units bmc-43 7200 long"
  "codec_roundtrip units_hold bmc-30 5400 long"
  "codec_roundtrip units_two bmc-36 5400 long"
  "codec_roundtrip units_cover cover 1800 long"
  "decompressor_unit bound bmc-40 5400 long"
  "ring_alloc luma full 3000"
  "ring_alloc chroma full 1500"
  "ring_alloc cover cover"
  "fetch_tracker prove full 1500"
  "fetch_tracker short full 600"
  "fetch_tracker cover cover"
  "header_mgr prove full"
  "header_mgr cover cover"
  "decompressor_parser prove full"
  "decompressor_parser cover cover"
  "codec_roundtrip bmc bmc-26"
  "codec_roundtrip stall bmc-28 720"
  "codec_roundtrip raw bmc-26"
  "codec_roundtrip constant bmc-26"
  "codec_roundtrip cover cover"
  "decompressor_bound free full"
  "decompressor_bound held full"
  "decompressor_bound free_block full"
  "decompressor_bound held_block full 900"
  "decompressor_bound cover cover"
  "decompressor_bound cover_held cover"
  "decompressor_bound cover_block cover"
  "decompressor_unit cover cover 900"
  "write_engine prove full 900"
  "write_engine cover cover 1200"
)

# One proof, its verdict line into the results folder
run_proof() {
  local index=$1 name=$2 task=$3 kind=$4 proof_limit=$5
  local sby_file="dv/formal/$name/$name.sby"
  local work="$build/${name}_$task"
  local log="$build/${name}_$task.log"
  local start status rc
  start=$(date +%s)
  if ! command -v sby >/dev/null; then
    status=ERROR
  else
    # The limit is on each process's processor time, so that a proof on a
    # loaded machine is not cut short. A proof that hangs without using the
    # processor still ends at ten times the limit.
    (
      ulimit -t "$proof_limit"
      exec timeout $((proof_limit * 10)) sby -f -d "$work" "$sby_file" "$task"
    ) >"$log" 2>&1
    rc=$?
    case $rc in
      0) status=PASS ;;
      2 | 4 | 124) status=FAIL ;;
      *) status=ERROR ;;
    esac
    # An undecided or timed-out proof counts as failed
    if [ "$status" = PASS ] && ! grep -q "DONE (PASS" "$log"; then status=FAIL; fi
  fi
  printf '%-6s %-20s %-10s %-8s %5ss  %s\n' "$status" "$name" "$task" "$kind" \
    "$(($(date +%s) - start))" "$log" >"$results/$index"
}

results="$build/results"
rm -rf "$results"
mkdir -p "$results"

# The proofs with the longest time limits start first, so that the longest
# one is not left to run alone at the end
selected=()
for entry in "${proofs[@]}"; do
  read -r name task kind proof_limit long <<<"$entry"
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* && " $* " != *" $name/$task "* ]]; then continue; fi
  [ "$set_name" = ci ] && [ "${long:-}" = long ] && continue
  [ "$proof_limit" = long ] && proof_limit=
  selected+=("${proof_limit:-$limit} $name $task $kind")
done
index=0
while read -r proof_limit name task kind; do
  [ -n "$name" ] || continue
  index=$((index + 1))
  slots_start run_proof "$(printf '%03d' $index)" "$name" "$task" "$kind" "$proof_limit"
done < <(printf '%s\n' "${selected[@]}" | sort -s -k1,1nr)
wait

failed=0
[ $index -gt 0 ] || { echo "formal: no proof selected"; exit 1; }
if [ "$(find "$results" -type f | wc -l)" -ne $index ]; then
  echo "formal: $index proofs started, $(find "$results" -type f | wc -l) verdicts"
  failed=1
fi
for file in "$results"/*; do
  line=$(cat "$file")
  echo "$line"
  if [[ $line != PASS* ]]; then
    failed=1
    tail -n 20 "${line##* }"
  fi
done
echo "formal: $index proofs, took $SECONDS s"
exit $failed

#!/usr/bin/env bash
# Runs every SymbiYosys proof, or those of the folders named as arguments,
# and prints one line per proof
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/formal"
limit=${FORMAL_TIMEOUT:-240}
mkdir -p "$build"
cd "$root" || exit 1
export TMPDIR=/tmp

# Proof folder, sby task, what a pass means and, where it differs from the
# default, the time limit in seconds. The bounded proofs (bmc-N) hold for the
# first N cycles after reset only, and a cover task passes when every cover
# statement of its harness is reached. The round trip's bmc-26 takes in the
# whole of its one tile, which is decoded by cycle 19, and bmc-28 the same
# tile with up to two stall cycles. The units' round trip (units) decodes its
# tile by cycle 42, by cycle 46 with four hold cycles (units_hold), and the
# second of two tiles by cycle 52 (units_two).
proofs=(
  "ring_alloc luma full 1800"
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
  "codec_roundtrip stall bmc-28"
  "codec_roundtrip raw bmc-26"
  "codec_roundtrip constant bmc-26"
  "codec_roundtrip cover cover"
  "codec_roundtrip units bmc-43 7200"
  "codec_roundtrip units_hold bmc-47 9000"
  "codec_roundtrip units_two bmc-53 14400"
  "decompressor_bound free full"
  "decompressor_bound held full"
  "decompressor_bound free_block full"
  "decompressor_bound held_block full 900"
  "decompressor_bound cover cover"
  "decompressor_bound cover_held cover"
  "decompressor_bound cover_block cover"
  "write_engine prove full 900"
  "write_engine cover cover 1200"
)

failed=0
for entry in "${proofs[@]}"; do
  read -r name task kind proof_limit <<<"$entry"
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then continue; fi
  sby_file="dv/formal/$name/$name.sby"
  work="$build/${name}_$task"
  log="$build/${name}_$task.log"
  start=$(date +%s)
  if ! command -v sby >/dev/null; then
    status=ERROR
  else
    timeout "${proof_limit:-$limit}" sby -f -d "$work" "$sby_file" "$task" >"$log" 2>&1
    rc=$?
    case $rc in
      0) status=PASS ;;
      2 | 4 | 124) status=FAIL ;;
      *) status=ERROR ;;
    esac
    # An undecided or timed-out proof counts as failed
    if [ "$status" = PASS ] && ! grep -q "DONE (PASS" "$log"; then status=FAIL; fi
  fi
  elapsed=$(($(date +%s) - start))
  printf '%-6s %-20s %-6s %-8s %4ss  %s\n' "$status" "$name" "$task" "$kind" "$elapsed" "$log"
  [ "$status" = PASS ] || failed=1
done

exit $failed

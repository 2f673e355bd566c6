#!/usr/bin/env bash
# Planted record fault against the output checker
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "${1:-$root/build/faults}" && cd "${1:-$root/build/faults}" && pwd)
copy=$out/copy
checker=${CHECKER:-$root/rtl/chk/pfh_output_chk.sv}
export BUILD_JOBS=${BUILD_JOBS:-2} JOBS=1 TMPDIR=${TMPDIR:-/tmp}

# Copy the tracked files, never the worktree itself
echo "faults: copying the repository to $copy"
rm -rf "$copy" && mkdir -p "$copy/build"
(cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy") || { echo "faults: copy failed"; exit 1; }
cp "$checker" "$copy/rtl/chk/pfh_output_chk.sv"

# Put the fault wrapper in the top's place in the copy
sed -i 's/^module pfh_top$/module pfh_top_core/' "$copy/rtl/top/pfh_top.sv"
grep -q '^module pfh_top_core$' "$copy/rtl/top/pfh_top.sv" || { echo "faults: top header not found"; exit 1; }
sed 's/^module pfh_rec_fault_top$/module pfh_top/' "$root/dv/faults/pfh_rec_fault_top.sv" > "$copy/rtl/top/pfh_rec_fault_top.sv"
echo "rtl/top/pfh_rec_fault_top.sv" >> "$copy/rtl/pfh.f"

# Run one per-message test in the small build
echo "le32_pair small 18" > "$copy/build/faults.list"
echo "faults: running le32_pair on the copy with a repeated unit planted in the sixth live record"
(cd "$copy" && env TESTS=build/faults.list ${CASES:+CASES="$CASES"} dv/run_tests.sh build/top) > "$out/run.log" 2>&1
log=$copy/build/top/logs/small.le32_pair.log
if [ ! -f "$log" ] || grep -q "did not build" "$log"; then
  tail -n 20 "$out/run.log"
  echo "faults: the test did not run"
  exit 1
fi

# The checker must name the repeated unit
if grep -q "live record unit" "$log"; then
  grep -m1 "live record unit" "$log"
  echo "faults: the output checker fired"
  exit 0
fi
echo "faults: the output checker did not fire"
exit 1

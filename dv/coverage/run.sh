#!/usr/bin/env bash
# Merge the coverage data of make test and judge it
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
runs=$(cd "${1:-$root/build/test}" 2> /dev/null && pwd) || { echo "coverage: no test output in ${1:-build/test}"; echo "coverage: FAIL"; exit 1; }
out=$runs/coverage
tool=${VERILATOR_COVERAGE:-verilator_coverage}
rm -rf "$out"
mkdir -p "$out"

command -v "$tool" > /dev/null || { echo "coverage: $tool is missing"; echo "coverage: FAIL"; exit 1; }

# List the data file every test of the three RTL suites must have written,
# and the record counters of every top-level test
expected=()
counters=()
while read -r test builds _; do
  [[ -z "$test" || "$test" == \#* ]] && continue
  for build in large small; do
    [[ "$builds" == both || "$builds" == "$build" ]] || continue
    expected+=("$runs/top/coverage/$build.$test.dat")
    counters+=("$runs/top/cover/$build.$test.txt")
  done
done < "$root/dv/tests/tests.list"
while read -r test seed _; do
  [[ -z "$test" || "$test" == \#* ]] && continue
  expected+=("$runs/unit_fx/coverage/$test.$seed.dat")
done < "$root/dv/unit/fx/tests.list"
while read -r test sizes seed _; do
  [[ -z "$test" || "$test" == \#* ]] && continue
  for size in large small; do
    [[ "$sizes" == both || "$sizes" == "$size" ]] && expected+=("$runs/unit_store/coverage/$size.$test.$seed.dat")
  done
done < "$root/dv/unit/store/tests.list"

missing=0
for file in "${expected[@]}" "${counters[@]}"; do
  [ -s "$file" ] || { echo "coverage: missing ${file#"$runs"/}"; missing=$((missing + 1)); }
done
if [ "$missing" -ne 0 ]; then
  echo "coverage: $missing of $((${#expected[@]} + ${#counters[@]})) files are missing"
  echo "coverage: FAIL"
  exit 1
fi
echo "coverage: merging ${#expected[@]} data files"

# Merge, then write lcov lines and annotated sources
cd "$root" || exit 1
if ! "$tool" --write "$out/merged.dat" "${expected[@]}" > "$out/merge.log" 2>&1 ||
  ! "$tool" --write-info "$out/merged.info" "$out/merged.dat" >> "$out/merge.log" 2>&1 ||
  ! "$tool" --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" >> "$out/merge.log" 2>&1; then
  tail -n 20 "$out/merge.log"
  echo "coverage: verilator_coverage failed"
  echo "coverage: FAIL"
  exit 1
fi
echo "coverage: annotated sources in $out/annotated"

python3 "$here/report.py" --info "$out/merged.info" --data "$out/merged.dat" \
  --records "$runs/top/cover" --exclusions "$here/exclusions.txt" \
  --points "$here/cover_points.txt" --known "$here/known_issues.txt"

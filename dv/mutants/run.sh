#!/usr/bin/env bash
# Mutant runner
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$(realpath "${1:-$root/dv/mutants/mutants.tsv}")
out=$(mkdir -p "${OUT:-build}/mutants" && cd "${OUT:-build}/mutants" && pwd)
limit=${MUTANT_TIMEOUT:-1200}
cd "$root"
for tool in ccache eqy python3; do
  command -v "$tool" > /dev/null || { echo "mutants: $tool is missing"; exit 1; }
done

# Share one compiler cache, with paths taken relative to each copy
export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$out/ccache} CCACHE_SLOPPINESS=pch_defines,time_macros
export BUILD_JOBS=${BUILD_JOBS:-2} JOBS=${JOBS:-2} TMPDIR=${TMPDIR:-/tmp}
ccache --zero-stats > /dev/null

# Split a test column: top:BUILD:TESTS, store:BUILD:TESTS, fx:TESTS, eqy:MODULE[:NET] or waived
parse() {
  suite=${1%%:*} tests=${1#*:} build=""
  [[ $suite == top || $suite == store ]] && build=${tests%%:*} tests=${tests#*:}
  case $suite in
    top) runner=dv/run_tests.sh list=dv/tests/tests.list ;;
    store) runner=dv/unit/store/run.sh list=dv/unit/store/tests.list ;;
    fx) runner=dv/unit/fx/run.sh list=dv/unit/fx/tests.list ;;
    eqy | waived) runner="" list=/dev/null ;;
    *) return 1 ;;
  esac
  # Take the named tests' lines from the suite's list, in the one build
  lines=$(awk -v tests=",$tests," -v build="$build" \
    '!/^#/ && index(tests, "," $1 ",") { if (build != "") $2 = build; print }' "$list")
  [[ $suite == eqy || $suite == waived ]] && return 0
  for name in ${tests//,/ }; do
    grep -q "^$name " <<< "$lines" || return 1
  done
}

# Copy the tracked files and apply one fault to the copy
make_copy() {
  rm -rf "$1" && mkdir -p "$1/build" && git ls-files -z | xargs -0 cp --parents -t "$1" || return 1
  [ -z "${2:-}" ] || python3 -c '
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
text = lines[number - 1] if number <= len(lines) else ""
if text.strip() != old:
    sys.exit(f"line {number} of {path} no longer reads as drawn")
lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))' "$1/$2" "$3" "$4" "$5"
}

# Run a suite's named tests in a copy, in the same folder as in the reference so the cache hits
run_suite() {
  echo "$lines" > "$1/build/$suite.list"
  (cd "$1" && CCACHE_BASEDIR="$1" TESTS="build/$suite.list" CASES="$2" FAIL_FAST=1 \
    timeout "$limit" "$runner" "build/$suite")
}

# Prove the mutated module (eqy:MODULE[:NET]) equivalent to the unchanged one, every partition
# by PDR. The mutated net itself is left unmatched, as only the module's behaviour must agree.
prove() {
  local module=${tests%%:*} net=${tests#*:} side tree
  for side in gold gate; do
    tree=$reference
    [ $side = gate ] && tree=$1
    sed "s#^#$tree/#" rtl/pfh.f > "$1/build/$side.f"
    printf "[%s]\nread_slang --allow-toplevel-iface-ports -f %s.f --top %s\nprep -top %s\nmemory_map\n\n" \
      $side $side "$module" "$module"
  done > "$1/build/mutant.eqy"
  [ "$net" = "$tests" ] || printf "[match *]\ngold-nomatch %s\ngate-nomatch %s\n\n" "$net" "$net" >> "$1/build/mutant.eqy"
  printf "[collect *]\njoin *\n\n[strategy pdr]\nuse sby\nengine abc pdr\n" >> "$1/build/mutant.eqy"
  (cd "$1/build" && timeout "$limit" eqy -j "$JOBS" -f mutant.eqy)
}

# Pick the rows, by id if asked, and gather the list lines of each suite
rows=()
declare -A wanted
while IFS=$'\t' read -r id unit file number class old new spec _ || [ -n "$id" ]; do
  [[ $id == id || $id == \#* ]] && continue
  [ -z "${IDS:-}" ] || grep -qw -- "$id" <<< "$IDS" || continue
  parse "$spec" || { echo "mutants: row $id names no suite or an unlisted test ($spec)"; exit 1; }
  rows+=("$id")
  wanted[$suite]+="$lines"$'\n'
done < "$table"
echo "mutants: ${#rows[@]} rows, ${MUTANT_JOBS:-3} at a time, load $(cut -d' ' -f1 /proc/loadavg)"

# Run every named test once without a fault, which also fills the cache and writes the cases
start=$SECONDS
reference=$out/reference
make_copy "$reference"
for suite in "${!wanted[@]}"; do
  parse "$suite:$suite:x"
  lines=$(sort -u <<< "${wanted[$suite]}" | sed '/^$/d')
  [ -z "$lines" ] || run_suite "$reference" "" > "$out/reference.$suite.log" 2>&1 &
done
wait
echo "mutants: reference runs took $((SECONDS - start)) s"
cases=$reference/build/top/cases

# Apply one row to its own copy, run its tests and judge the result
mutant() {
  local id=$1 copy=$out/m$1 log=$out/m$1.log result status started=$SECONDS
  parse "$6"
  if ! make_copy "$copy" "$2" "$3" "$4" "$5" > "$log" 2>&1; then
    result="not built, the line no longer reads as drawn"
  elif [ "$suite" = waived ]; then
    result="waived, $7"
  elif [ "$suite" = eqy ]; then
    prove "$copy" >> "$log" 2>&1
    status=$?
    result="not proved equivalent, eqy ended with $status"
    [ $status -eq 0 ] && grep -q "Successfully proved designs equivalent" "$log" && result="equivalent, proved by eqy"
  elif grep -q "^FAIL " "$out/reference.$suite.log" || ! grep -q "^PASS " "$out/reference.$suite.log"; then
    result="not run, the reference run of $suite failed"
  else
    run_suite "$copy" "$cases" >> "$log" 2>&1
    status=$?
    # Only a test that ran and reported an unlisted failure kills
    if [ $status -eq 124 ]; then
      result="not a kill, wall-clock time-out after $limit s"
    elif grep -qsx 124 "$copy/build/$suite"/logs/*.status || grep -q "wall-clock time-out" "$log"; then
      result="not a kill, a test reached its wall-clock limit"
    elif grep -qE "build failed|did not build" "$log"; then
      result="not a kill, the testbench did not build"
    elif [ $status -eq 0 ]; then
      result="SURVIVED"
    elif grep "^FAIL " "$log" | grep -qv "(known issue: "; then
      result="killed by $(grep "^FAIL " "$log" | grep -v "(known issue: " | head -n 1 | cut -d' ' -f2-3)"
    else
      result="not a kill, no test result"
    fi
  fi
  echo "$result" > "$out/m$id.result"
  echo "mutant $id: $result after $((SECONDS - started)) s"
  [[ $result == killed* || $result == equivalent* ]] && rm -rf "$copy"
}

# Run the rows side by side
start=$SECONDS
rm -f "$out"/m*.result
while IFS=$'\t' read -r id unit file number class old new spec notes || [ -n "$id" ]; do
  [[ " ${rows[*]} " == *" $id "* ]] || continue
  while [ "$(jobs -rp | wc -l)" -ge "${MUTANT_JOBS:-3}" ]; do wait -n; done
  echo "mutant $id ($unit, $file:$number): $spec"
  mutant "$id" "$file" "$number" "$old" "$new" "$spec" "$notes" &
done < "$table"
wait
echo "mutants: mutant runs took $((SECONDS - start)) s"
ccache --show-stats | grep -E "^ *(Hits|Misses):" | head -n 2 | sed 's/^ */mutants: cache /'

# Report in table order, and fail on any row neither killed nor proved equivalent, past two waivers
bad=0
waived=0
for id in "${rows[@]}"; do
  result=$(cat "$out/m$id.result" 2> /dev/null || echo "no result")
  printf "  %-3s %s\n" "$id" "$result"
  [[ $result == waived* ]] && waived=$((waived + 1))
  [[ $result == killed* || $result == equivalent* || $result == waived* ]] || bad=$((bad + 1))
done
[ $waived -le 2 ] || { echo "mutants: $waived rows waived, more than two"; bad=$((bad + 1)); }
echo "mutants: $((${#rows[@]} - bad - waived)) of ${#rows[@]} rows killed or proved equivalent, $waived waived"
[ $bad -eq 0 ]

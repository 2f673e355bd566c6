#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its test
set -uo pipefail

table=${1:-dv/mutants/mutants.tsv}
units=${UNITS:-}
mkdir -p "${OUT:-build}/mutants"
# Keep the folder absolute, because each test runs inside its copy
out=$(cd "${OUT:-build}/mutants" && pwd)
killed=0
survived=0
failed=0

while IFS=$'\t' read -r id unit file line class old new test; do
  [ "$id" = "id" ] && continue
  if [ -n "$units" ] && ! grep -qw "$unit" <<< "$units"; then
    continue
  fi
  if [ -n "${IDS:-}" ] && ! grep -qw "$id" <<< "$IDS"; then
    continue
  fi
  copy="$out/m$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"

  # Apply the fault to the copy only
  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path, encoding="utf-8").read().split("\n")
if lines[number - 1].strip() != old:
    sys.exit(f"line {number} of {path} no longer reads as drawn")
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w", encoding="utf-8").write("\n".join(lines))
PY
  then
    echo "mutant $id: FAILED to apply"
    failed=$((failed + 1))
    continue
  fi

  echo "mutant $id ($unit, $file:$line): running $test"
  (cd "$copy" && timeout "${MUTANT_TIMEOUT:-900}" make --no-print-directory OUT=build "$test" > "$out/m$id.log" 2>&1)
  status=$?
  if [ "$status" -eq 0 ]; then
    echo "mutant $id: SURVIVED"
    survived=$((survived + 1))
  elif [ "$status" -eq 124 ]; then
    echo "mutant $id: wall-clock time-out, not a kill"
    failed=$((failed + 1))
  elif grep -qE "^[0-9]+ passed, [1-9][0-9]* failed" "$out/m$id.log" && ! grep -qE "build failed|did not build" "$out/m$id.log"; then
    echo "mutant $id: killed"
    killed=$((killed + 1))
  else
    # A build error or a run that reported nothing is no kill
    echo "mutant $id: test did not run to a result, not a kill"
    failed=$((failed + 1))
  fi
done < "$table"

echo "mutants: $killed killed, $survived survived, $failed not run"
[ "$survived" -eq 0 ] && [ "$failed" -eq 0 ]

#!/usr/bin/env bash
# Run every test suite and add up their closing lines
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-$root/build}" && cd "${1:-$root/build}" && pwd)
suites=(model unit_fx unit_store top)
passed=0
failed=0
listed=0
status=0

# Start the suites side by side, each with its own log
declare -A pids
for suite in "${suites[@]}"; do
  log="$out/$suite.log"
  case $suite in
    model) "$root/dv/model/run.sh" "$out/model" > "$log" 2>&1 & ;;
    unit_fx) "$root/dv/unit/fx/run.sh" "$out/unit_fx" > "$log" 2>&1 & ;;
    unit_store) "$root/dv/unit/store/run.sh" "$out/unit_store" > "$log" 2>&1 & ;;
    top) "$root/dv/run_tests.sh" "$out/top" > "$log" 2>&1 & ;;
  esac
  pids[$suite]=$!
  echo "test: started $suite, log $log"
done

# Collect each suite's closing line
for suite in "${suites[@]}"; do
  wait "${pids[$suite]}"
  code=$?
  log="$out/$suite.log"
  grep -E "^FAIL |^PASS .*candidate to take off" "$log" | sed "s/^/  $suite: /" || true
  line=$(grep -E "^[0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "test: $suite printed no closing line (exit $code)"
    failed=$((failed + 1))
    status=1
    continue
  fi
  echo "test: $suite: $line (exit $code)"
  suite_passed=$(sed -E 's/^([0-9]+) passed.*/\1/' <<< "$line")
  suite_failed=$(sed -E 's/^[0-9]+ passed, ([0-9]+) failed.*/\1/' <<< "$line")
  passed=$((passed + suite_passed))
  listed=$((listed + $(grep -c "^FAIL .*(known issue: " "$log")))
  failed=$((failed + suite_failed))
  [ "$code" -eq 0 ] || status=1
done

echo "test: $listed of the failures are known issues"
echo "$passed passed, $failed failed"
exit $status

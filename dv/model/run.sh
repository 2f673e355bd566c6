#!/usr/bin/env bash
# Reference model self-check
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "${1:-$root/build/model}" && cd "${1:-$root/build/model}" && pwd)
source "$root/dv/known_issues.sh"

# Build the self-check
echo "model: building the self-check"
if ! g++ -std=c++17 -O2 -Wall -Wextra -I"$root/dv/model" -I"$root/sw" \
  "$root/dv/model/pfh_record.cpp" "$root/dv/model/pfh_engine.cpp" \
  "$root/dv/model/pfh_model.cpp" "$root/dv/model/test_model.cpp" -o "$out/test_model"; then
  echo "model: build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run it and count each check.
# The model keeps no known-issue list, so every failure fails the run.
echo "model: running"
(cd "$out" && timeout 900 "$out/test_model") > "$out/test_model.log" 2>&1
code=$?
closing=""
while IFS= read -r line; do
  case $line in
    "PASS "*)
      known_result "${line#PASS }" 0 "" ;;
    "FAIL "*)
      known_result "${line#FAIL }" 1 "" || true ;;
    *)
      if [[ $line =~ ^[0-9]+\ passed,\ [0-9]+\ failed$ ]]; then
        closing=$line
      else
        echo "    $line"
      fi ;;
  esac
done < "$out/test_model.log"

# A crash or a count that disagrees with the verdicts is a failure
if [ "$closing" != "$known_passed passed, $known_failed failed" ]; then
  echo "model: the self-check ended with exit $code and closing line '${closing:-none}'"
  known_result "self-check run" 1 "" || true
elif [ "$code" -ne 0 ] && [ "$known_failed" -eq 0 ]; then
  echo "model: the self-check exited with $code"
  known_result "self-check run" 1 "" || true
fi
known_summary model

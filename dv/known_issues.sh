# Known-issue handling for the suite runners

known_passed=0
known_failed=0
known_listed=0
known_candidates=0

# Print the reason a test is listed for, or nothing.
# A list line holds one column per key, then the reason. A column of * matches
# any key, and otherwise it must contain every comma-separated item of the key,
# so an empty key matches any column.
known_reason() {
  local list=${!#}
  [ -f "$list" ] || return 0
  awk -v count=$(($# - 1)) '
    BEGIN {
      for (i = 1; i <= count; i++) {
        key[i] = ARGV[i]
        ARGV[i] = ""
      }
    }
    /^[[:space:]]*(#|$)/ || NF <= count { next }
    {
      for (i = 1; i <= count; i++) {
        if ($i == "*") continue
        allowed = "," $i ","
        items = split(key[i], item, ",")
        for (j = 1; j <= items; j++) if (index(allowed, "," item[j] ",") == 0) next
      }
      for (i = 1; i <= count; i++) $i = ""
      sub(/^ +/, "")
      print
      exit
    }' "$@"
}

# Count one result and print its verdict line.
# Return 1 for a failure that is not listed.
known_result() {
  local label=$1 status=$2 reason=$3 detail=${4:-}
  if [ "$status" -eq 0 ]; then
    known_passed=$((known_passed + 1))
    if [ -n "$reason" ]; then
      known_candidates=$((known_candidates + 1))
      echo "PASS $label (listed as a known issue, a candidate to take off the list)"
    else
      echo "PASS $label"
    fi
    return 0
  fi
  known_failed=$((known_failed + 1))
  if [ -n "$reason" ]; then
    known_listed=$((known_listed + 1))
    echo "FAIL $label (known issue: $reason)"
    return 0
  fi
  echo "FAIL $label${detail:+ ($detail)}"
  return 1
}

# Print the closing lines and return the suite's status
known_summary() {
  local suite=$1
  echo "$suite: $known_listed of the failures are known issues"
  [ "$known_candidates" -eq 0 ] || echo "$suite: $known_candidates listed tests passed"
  echo "$known_passed passed, $known_failed failed"
  [ $((known_failed - known_listed)) -eq 0 ]
}

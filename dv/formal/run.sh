#!/usr/bin/env bash
# Formal proofs
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=$(mkdir -p "${1:-$root/build/formal}" && cd "${1:-$root/build/formal}" && pwd)
export TMPDIR=${TMPDIR:-/tmp}

# Check the tools
for tool in sby yosys yosys-smtbmc yosys-abc bitwuzla; do
  command -v "$tool" > /dev/null || { echo "formal: $tool is missing"; echo "0 passed, 1 failed"; exit 1; }
done

# Read one option or engine line of a proof file, for one task or for all
setting() {
  awk -v section_name="[$2]" -v key="$3" -v task="$4:" '
    /^\[/ { section = $0; next }
    section != section_name || !NF { next }
    {
      line = $0
      if ($1 ~ /:$/) {
        if ($1 != task) next
        line = substr($0, index($0, ":") + 1)
      }
      sub(/^ +/, "", line)
      split(line, word, " ")
      if (key == "" || word[1] == key) { print line; exit }
    }
  ' "$1"
}

passed=0
failed=0

# Start every proof file at once, from the repository root
cd "$root"
for sby_file in dv/formal/*.sby; do
  name=$(basename "$sby_file" .sby)
  echo "formal: starting $name"
  rm -rf "$out/$name" "$out/$name"_* "$out/$name.time"
  (
    start=$SECONDS
    sby -f "$sby_file" --prefix "$out/$name" > "$out/$name.log" 2>&1
    echo $((SECONDS - start)) > "$out/$name.time"
  ) &
done
wait

# Report every task of every file
for sby_file in dv/formal/*.sby; do
  name=$(basename "$sby_file" .sby)
  tasks=$(awk '/^\[/ { section = $0; next } section == "[tasks]" && NF { print $1 }' "$sby_file")
  [ -n "$tasks" ] || tasks=-
  elapsed=$(cat "$out/$name.time" 2> /dev/null || echo "?")

  for task in $tasks; do
    dir=$out/$name
    label=$name
    if [ "$task" != - ]; then
      dir=${dir}_$task
      label=$name/$task
    fi
    mode=$(setting "$sby_file" options mode "$task" | awk '{ print $2 }')
    depth=$(setting "$sby_file" options depth "$task" | awk '{ print $2 }')
    engine=$(setting "$sby_file" engines "" "$task")
    status=$(awk '{ print $1; exit }' "$dir/status" 2> /dev/null)
    [ -n "$status" ] || status=ERROR

    # A prove by smtbmc is k-induction to the stated depth, by abc pdr it is unbounded
    case "$mode" in
      prove) [[ "$engine" == smtbmc* ]] && kind="prove, k-induction depth $depth" || kind="prove, unbounded" ;;
      bmc) kind="bounded, depth $depth" ;;
      *) kind="$mode" ;;
    esac

    if [ "$status" = PASS ]; then
      passed=$((passed + 1))
      echo "formal: $label PASS ($kind, $engine, ${elapsed} s for the file)"
    else
      failed=$((failed + 1))
      echo "formal: $label $status ($kind, $engine), see $out/$name.log"
      grep -h "summary:" "$out/$name.log" | grep -i "failed\|error\|trace" | head -n 10
    fi
  done
done

echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]

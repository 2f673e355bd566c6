#!/usr/bin/env bash
# Top-level test runner
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-$root/build/dv}" && cd "${1:-$root/build/dv}" && pwd)
list=${TESTS:-$root/dv/tests/tests.list}
known=$root/dv/tests/known_issues.txt
source "$root/dv/known_issues.sh"
verilator=${VERILATOR:-verilator}
export TMPDIR=${TMPDIR:-/tmp}

# Check the tools
for tool in "$verilator" python3 tshark g++; do
  command -v "$tool" > /dev/null || { echo "run_tests: $tool is missing"; echo "0 passed, 1 failed"; exit 1; }
done
python3 -c "import scapy" 2> /dev/null || { echo "run_tests: scapy is missing"; echo "0 passed, 1 failed"; exit 1; }

# Write the case pcaps, or link a folder written by an earlier run
[ -L "$out/cases" ] && rm "$out/cases"
if [ -n "${CASES:-}" ]; then
  cases=$(cd "$CASES" 2> /dev/null && pwd) || { echo "run_tests: no cases in $CASES"; echo "0 passed, 1 failed"; exit 1; }
  echo "run_tests: using the cases in $cases"
  if [ "$cases" != "$out/cases" ]; then
    rm -rf "$out/cases"
    ln -s "$cases" "$out/cases"
  fi
else
  echo "run_tests: generating cases in $out"
  if ! python3 "$root/dv/tests/cases/gen_cases.py" --out "$out"; then
    echo "run_tests: case generation failed"
    echo "0 passed, 1 failed"
    exit 1
  fi
fi

# Write the random formats while the testbenches build
rm -rf "$out"/cases/*/random
python3 "$root/dv/tests/cases/gen_random.py" --out "$out" > "$out/gen_random.log" 2>&1 &
random_cases=$!

# Build both testbenches
sources=("$root"/dv/harness/*.cpp)
model_sources=()
model_flag=""
if compgen -G "$root/dv/model/*.cpp" > /dev/null; then
  for file in "$root"/dv/model/*.cpp; do
    case $(basename "$file") in
      *main*.cpp | *test*.cpp) ;;
      *) model_sources+=("$file") ;;
    esac
  done
else
  echo "run_tests: no reference model sources, model comparisons will fail"
  model_flag="-DPFH_WITHOUT_MODEL"
fi
checkers=()
[ -f "$root/rtl/chk.f" ] && checkers=(-f rtl/chk.f)

# Collect line and branch coverage when asked
coverage_flags=()
if [ -n "${COVERAGE:-}" ]; then
  coverage_flags=(--coverage-line --coverage-user)
  rm -rf "$out/coverage"
  mkdir -p "$out/coverage"
fi

build() {
  local name=$1 lines=$2 feeds=$3 engines=$4 kib=$5 banks=$6
  local start=$SECONDS
  echo "run_tests: building the $name testbench with $build_jobs jobs, load $(cut -d' ' -f1 /proc/loadavg)"

  # Under ccache, compile every split file alone and without the precompiled
  # header. The header's binary differs between folders, and a grouped file
  # would recompile whole for a one-line change elsewhere in its group.
  local cache_flags=() cache_make=""
  if [ -n "${OBJCACHE:-}" ]; then
    cache_flags=(--output-groups 0)
    cache_make="VK_PCH_I_FAST= VK_PCH_I_SLOW="
  fi

  # Split the C++ finely and compile it at -O1, so that the large build fits CI.
  # The object folder is kept, so a later run compiles only what changed.
  (cd "$root" && "$verilator" --cc --exe --build -j "$build_jobs" --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style --top-module pfh_top -f rtl/pfh_$name.f "${checkers[@]}" "${coverage_flags[@]}" ${VERILATOR_FLAGS:-} \
    --output-split 5000 --output-split-cfuncs 500 "${cache_flags[@]}" \
    -GNUM_LINES="$lines" -GNUM_FEEDS="$feeds" -GNUM_ENGINES="$engines" -GSTORE_KIB="$kib" -GSTORE_BANKS="$banks" \
    -CFLAGS "-std=c++17 -I$root/sw -I$root/dv/model -I$root/dv/harness $model_flag" \
    -CFLAGS "-DPFH_NUM_LINES=$lines -DPFH_NUM_FEEDS=$feeds -DPFH_NUM_ENGINES=$engines" \
    -CFLAGS "-DPFH_STORE_KIB=$kib -DPFH_STORE_BANKS=$banks" \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O2 $cache_make" \
    -Mdir "$out/obj_$name" -o "tb_$name" "${sources[@]}" "${model_sources[@]}") \
    > "$out/build_$name.log" 2>&1
  local status=$?
  echo "run_tests: $name build took $((SECONDS - start)) s, load $(cut -d' ' -f1 /proc/loadavg)"
  [ $status -eq 0 ] || { tail -n 40 "$out/build_$name.log"; echo "run_tests: $name build failed"; }
  return $status
}

# Find the builds that the list needs
need_large=0
need_small=0
while read -r test builds _; do
  [[ -z "$test" || "$test" == \#* ]] && continue
  [[ "$builds" == both || "$builds" == large ]] && need_large=1
  [[ "$builds" == both || "$builds" == small ]] && need_small=1
done < "$list"

# Build them at once, each with every core
build_jobs=${BUILD_JOBS:-$(nproc)}
built_large=0
built_small=0
[ "$need_large" -eq 1 ] && { build large 8 4 4 256 4 & large_build=$!; }
[ "$need_small" -eq 1 ] && { build small 2 1 1 32 2 & small_build=$!; }
[ "$need_large" -eq 1 ] && wait "$large_build" && built_large=1
[ "$need_small" -eq 1 ] && wait "$small_build" && built_small=1
wait $random_cases || echo "run_tests: random format generation failed, so random_formats will fail"
cat "$out/gen_random.log"

# Run the list, several tests at a time
jobs=${JOBS:-$(nproc)}
mkdir -p "$out/logs"
rm -rf "$out/cover"
names=()
run_one() {
  local build_name=$1 test=$2 seed=$3 log=$4
  (cd "$out" && timeout 900 env PFH_ROOT="$root" PFH_BUILD_DIR="$out" \
    "$out/obj_$build_name/tb_$build_name" +test="$test" +seed="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$out/coverage/$build_name.$test.dat") > "$log" 2>&1
  echo $? > "$log.status"
  echo "run_tests: finished $build_name/$test"
}
while read -r test builds seed _; do
  [[ -z "$test" || "$test" == \#* ]] && continue
  for build_name in large small; do
    [[ "$builds" == both || "$builds" == "$build_name" ]] || continue
    log="$out/logs/$build_name.$test.log"
    rm -f "$log" "$log.status"
    names+=("$build_name $test $seed")
    built_var=built_$build_name
    if [ "${!built_var}" -ne 1 ]; then
      echo "run_tests: the $build_name testbench did not build" > "$log"
      echo 1 > "$log.status"
      continue
    fi
    echo "run_tests: starting $build_name/$test seed $seed"
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    run_one "$build_name" "$test" "$seed" "$log" &
  done
done < "$list"
wait

# Name the kinds of failure in a test's log, with the feed where a line gives one.
# A listed test is excused only when its row names every kind its run shows.
failure_kinds() {
  local log=$1 test=$2
  awk -v test="$test" '
    function add(kind) { if (!(kind in seen)) { seen[kind] = 1; list = list (list == "" ? "" : ",") kind } }
    /Assertion failed|^%Error/ { add("assert"); next }
    /further failures are counted but not printed/ { add("unprinted"); next }
    $0 ~ "^(PASS|FAIL) " test " seed " { closed = 1; next }
    !/^  FAIL: / { next }
    {
      text = substr($0, 9)
      feed = ""
      if (match(text, /^feed [0-9]+/)) feed = ":" substr(text, 6, RLENGTH - 5)
      if (text ~ /^feed [0-9]+ record |^feed [0-9]+: block emitted /) add("records" feed)
      else if (text ~ /^feed [0-9]+ request |^feed [0-9]+: block sent /) add("requests" feed)
      else if (text ~ /that a line delivered|a line delivered were never emitted/) add("delivery" feed)
      else if (text ~ /duplicates and late copies together/) add("counts")
      else if (text ~ /^feed [0-9]+ line [0-9]+ dropped /) add("drops" feed)
      else if (text ~ /^read of /) add("reads")
      else if (text ~ /^write of /) add("writes")
      else if (text ~ /^test stopped: /) add("stopped")
      else if (text ~ /timed out after|did not go quiet/) add("timeout")
      else if (text ~ /unit twice|do not increase|does not follow its emitted|more than one gap record|below NEXT_SEQ|usable distance|held plus free/) add("invariant" feed)
      else add("other")
    }
    END {
      if (!closed) add("abort")
      print (list == "" ? "abort" : list)
    }' "$log"
}

# Report every test in list order
for entry in "${names[@]}"; do
  read -r build_name test seed <<< "$entry"
  name="$build_name/$test"
  log="$out/logs/$build_name.$test.log"
  status=$(cat "$log.status" 2> /dev/null || echo 1)
  grep -q "^PASS $test " "$log" || status=1
  echo "run_tests: $name seed $seed"
  sed 's/^/    /' "$log" | tail -n 40
  kinds=""
  [ "$status" -eq 0 ] || kinds=$(failure_kinds "$log" "$test")
  known_result "$name" "$status" "$(known_reason "$name" "$kinds" "$known")" "$kinds" || true
done

# Sum the record-level cover points over every test
if compgen -G "$out/cover/*.txt" > /dev/null; then
  echo "run_tests: cover points, hits over all tests"
  awk '{ hits[$1] += $2 } END { for (name in hits) printf "    %-20s %d\n", name, hits[name] }' "$out"/cover/*.txt | sort
fi

known_summary run_tests

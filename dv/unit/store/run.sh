#!/usr/bin/env bash
# Reorder store unit tests
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=$(mkdir -p "${1:-$root/build/unit_store}" && cd "${1:-$root/build/unit_store}" && pwd)
list=${TESTS:-$here/tests.list}
known=$here/known_issues.txt
source "$root/dv/known_issues.sh"
verilator=${VERILATOR:-verilator}
jobs=${JOBS:-4}
export TMPDIR=${TMPDIR:-/tmp}

# Check the tools
for tool in "$verilator" g++; do
  command -v "$tool" > /dev/null || { echo "unit_store: $tool is missing"; echo "0 passed, 1 failed"; exit 1; }
done

# Under ccache, compile small split files alone and without the precompiled
# header, so that a mutant recompiles only the files its fault changed
cache_flags=()
if [ -n "${OBJCACHE:-}" ]; then
  cache_flags=(--output-split 5000 --output-split-cfuncs 500 --output-groups 0 -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW=")
fi

# Collect line and branch coverage when asked
coverage_flags=()
if [ -n "${COVERAGE:-}" ]; then
  coverage_flags=(--coverage-line --coverage-user)
  rm -rf "$out/coverage"
  mkdir -p "$out/coverage"
fi

# Build one testbench per store size
build() {
  local name=$1 sources=$2 feeds=$3 blocks=$4 banks=$5
  echo "unit_store: building the $name testbench in $out/obj_$name"
  (cd "$root" && "$verilator" --cc --exe --build -j "$jobs" --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style --top-module pfh_store_tb "${cache_flags[@]}" "${coverage_flags[@]}" \
    -GNUM_SRC="$sources" -GNUM_FEEDS="$feeds" -GSTORE_BLOCKS="$blocks" -GSTORE_BANKS="$banks" \
    rtl/pkg/pfh_pkg.sv rtl/if/*.sv rtl/common/*.sv \
    rtl/store/pfh_reorder_store.sv rtl/store/pfh_store_*.sv -f dv/models/pfh_models.f \
    rtl/chk/pfh_reorder_store_chk.sv rtl/chk/pfh_rr_arb_chk.sv dv/unit/store/pfh_store_tb.sv \
    -CFLAGS "-O2 -std=c++17 -I$root/dv/unit/store" \
    -CFLAGS "-DPFH_SOURCES=$sources -DPFH_FEEDS=$feeds -DPFH_BLOCKS=$blocks -DPFH_BANKS=$banks" \
    -Mdir "$out/obj_$name" -o tb_store \
    dv/unit/store/bench.cpp dv/unit/store/tests.cpp) > "$out/build_$name.log" 2>&1
  local status=$?
  [ $status -eq 0 ] || { tail -n 40 "$out/build_$name.log"; echo "unit_store: the $name build failed"; }
  return $status
}

# Build only the sizes that the list needs
need_large=0
need_small=0
while read -r test sizes _; do
  [[ -z "$test" || "$test" == \#* ]] && continue
  [[ "$sizes" == both || "$sizes" == large ]] && need_large=1
  [[ "$sizes" == both || "$sizes" == small ]] && need_small=1
done < "$list"
built_large=0
built_small=0
[ "$need_large" -eq 1 ] && { build large 9 4 4096 4 & large_build=$!; }
[ "$need_small" -eq 1 ] && { build small 3 1 512 2 & small_build=$!; }
[ "$need_large" -eq 1 ] && wait "$large_build" && built_large=1
[ "$need_small" -eq 1 ] && wait "$small_build" && built_small=1

# Run the list, several tests at a time
mkdir -p "$out/logs"
names=()
run_one() {
  local size=$1 test=$2 seed=$3 log=$4
  (cd "$out" && timeout 900 "$out/obj_$size/tb_store" +test="$test" +seed="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$out/coverage/$size.$test.$seed.dat") > "$log" 2>&1
  echo $? > "$log.status"
  echo "unit_store: finished $size/$test seed $seed"
}
while read -r test sizes seed _; do
  [[ -z "$test" || "$test" == \#* ]] && continue
  for size in large small; do
    [[ "$sizes" == both || "$sizes" == "$size" ]] || continue
    log="$out/logs/$size.$test.$seed.log"
    rm -f "$log" "$log.status"
    names+=("$size $test $seed")
    built_var=built_$size
    if [ "${!built_var}" -ne 1 ]; then
      echo "unit_store: the $size testbench did not build" > "$log"
      echo 1 > "$log.status"
      continue
    fi
    echo "unit_store: starting $size/$test seed $seed"
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    run_one "$size" "$test" "$seed" "$log" &
  done
done < "$list"
wait

# Report every test in list order, with the kinds of failure each one saw
for entry in "${names[@]}"; do
  read -r size test seed <<< "$entry"
  name="$size/$test"
  log="$out/logs/$size.$test.$seed.log"
  status=$(cat "$log.status" 2> /dev/null || echo 1)
  grep -q "^PASS $test\$" "$log" || status=1
  echo "unit_store: $name seed $seed"
  sed 's/^/    /' "$log" | tail -n 30
  kinds=""
  if [ "$status" -ne 0 ]; then
    kinds=$(sed -n "s/^FAIL $test \([a-z_,]*\) (.*/\1/p" "$log" | head -n 1)
    grep -q "Assertion failed" "$log" && kinds=${kinds:+$kinds,}assert
    [ -n "$kinds" ] || kinds=abort
  fi
  known_result "$name $seed" "$status" "$(known_reason "$name" "$seed" "$kinds" "$known")" "$kinds" || true
done

known_summary unit_store

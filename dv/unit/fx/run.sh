#!/usr/bin/env bash
# Extraction engine unit tests
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=$(mkdir -p "${1:-$root/build/unit_fx}" && cd "${1:-$root/build/unit_fx}" && pwd)
list=${TESTS:-$here/tests.list}
known=$here/known_issues.txt
source "$root/dv/known_issues.sh"
verilator=${VERILATOR:-verilator}
jobs=${JOBS:-4}
export TMPDIR=${TMPDIR:-/tmp}

# Check the tools
for tool in "$verilator" g++; do
  command -v "$tool" > /dev/null || { echo "unit_fx: $tool is missing"; echo "0 passed, 1 failed"; exit 1; }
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

# Build the testbench once
echo "unit_fx: building in $out"
(cd "$root" && "$verilator" --cc --exe --build -j "$jobs" --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style --top-module pfh_fx_tb "${cache_flags[@]}" "${coverage_flags[@]}" \
  rtl/pkg/pfh_pkg.sv rtl/if/*.sv rtl/common/*.sv rtl/fx/*.sv dv/models/*.v \
  rtl/chk/pfh_fx_engine_chk.sv dv/unit/fx/pfh_fx_tb.sv \
  -CFLAGS "-O2 -std=c++17 -I$root/sw -I$root/dv/model -I$root/dv/unit/fx" \
  -Mdir "$out/obj" -o tb_fx \
  dv/unit/fx/bench.cpp dv/unit/fx/tests.cpp dv/model/pfh_record.cpp dv/model/pfh_engine.cpp) \
  > "$out/build.log" 2>&1
if [ $? -ne 0 ]; then
  tail -n 40 "$out/build.log"
  echo "unit_fx: build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run the list
mkdir -p "$out/logs"
while read -r test seed _; do
  [[ -z "$test" || "$test" == \#* ]] && continue
  log="$out/logs/$test.$seed.log"
  echo "unit_fx: $test seed $seed"
  (cd "$out" && timeout 900 "$out/obj/tb_fx" +test="$test" +seed="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$out/coverage/$test.$seed.dat") > "$log" 2>&1
  status=$?
  sed 's/^/    /' "$log" | tail -n 40
  [ $status -ne 124 ] || echo "unit_fx: $test reached the wall-clock time-out"
  grep -q "^PASS $test\$" "$log" || status=1

  # Stop a mutant run at its first unlisted failure
  if ! known_result "$test $seed" "$status" "$(known_reason "$test" "$seed" "$known")" && [ -n "${FAIL_FAST:-}" ]; then
    echo "unit_fx: stopping at the first unlisted failure"
    break
  fi
done < "$list"

known_summary unit_fx

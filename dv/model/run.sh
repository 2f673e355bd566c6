#!/usr/bin/env bash
# Build and run the reference model's self-check
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/model}
mkdir -p "$out"
echo "model: building the self-check"
g++ -std=c++17 -O2 -Wall -Wextra -I"$root/dv/model" -I"$root/sw" \
  "$root/dv/model/pfh_record.cpp" "$root/dv/model/pfh_engine.cpp" \
  "$root/dv/model/pfh_model.cpp" "$root/dv/model/test_model.cpp" -o "$out/test_model"
echo "model: running"
"$out/test_model"

#!/bin/bash
# Schedule model, vectors and the Verilator run of tb_mk_agu. Usage: run.sh BUILD_DIR
set -euo pipefail
build=${1:?build folder}
cd "$(dirname "$0")/../../.."
mkdir -p "$build"
python3 dv/unit/agu/schedule.py --vectors "$build/vec" | tee "$build/schedule.log"
verilator --binary --assert --timing --coverage -Irtl -f dv/unit/agu/files.f --top-module tb_mk_agu \
  -Mdir "$build/obj" -j 8 -Wno-fatal -Wno-lint -Wno-style > "$build/verilate.log" 2>&1
(cd "$build" && ./obj/Vtb +vectors="$build/vec") | tee "$build/tb.log"
grep -q "agu: [0-9]* passed, 0 failed" "$build/tb.log"

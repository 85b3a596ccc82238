#!/bin/sh
# Builds the bg_null harness: build.sh [NAME]
#   NAME         prints PASS NAME when the build succeeds, for the test runner
#   BG_RTL_ROOT  folder that the design's file list and its paths are relative to (default: this
#                project), for a design from another checkout, which is only read
#   BG_NULL_F    file list of the design under BG_RTL_ROOT (default: rtl/null.f)
#   BG_MODEL_ROOT  folder whose dv/model holds the reference model (default: this project), for a
#                model from another checkout, which is only read
#   BG_VERILATE  verilating command (default: verilator)
#   BG_JOBS      compile jobs (default: 2)
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
name=${1:-}
rtl_root=$(cd "${BG_RTL_ROOT:-$root}" && pwd)
model=$(cd "${BG_MODEL_ROOT:-$root}/dv/model" && pwd)
flist=${BG_NULL_F:-rtl/null.f}
verilate=${BG_VERILATE:-verilator}
jobs=${BG_JOBS:-2}
out=$root/build/null
mkdir -p "$out"
[ -f "$rtl_root/$flist" ] || { echo "build.sh: $rtl_root/$flist not found" >&2; exit 1; }

# one build at a time; the cases wait for it through the runner
exec 9>"$out/.lock"
flock 9

# objects built against another model's header would not be rebuilt, so a change of model starts
# afresh
if [ "$(cat "$out/model" 2>/dev/null)" != "$model" ]; then
  rm -rf "$out/obj"
  echo "$model" > "$out/model"
fi

cd "$rtl_root"
# shellcheck disable=SC2086
$verilate --cc --exe --build -j "$jobs" -O3 \
  --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_null \
  -CFLAGS "-std=c++17 -I$model" \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
  -f "$flist" "$root/dv/null/tb_null.sv" "$root/dv/null/tb_null.cpp" "$model/bg_null.cpp" \
  -Mdir "$out/obj" -o tb_null_sim > "$out/build.log" 2>&1 || {
  tail -30 "$out/build.log" >&2
  echo "build.sh: build failed, log in $out/build.log" >&2
  exit 1
}
echo "design: $rtl_root/$flist"
echo "model: $model"
echo "$out/obj/tb_null_sim"
[ -z "$name" ] || echo "PASS $name"

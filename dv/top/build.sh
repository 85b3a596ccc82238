#!/bin/sh
# Builds the top-level harness: build.sh default|reduced
#   BG_VERILATE   verilating command (default: verilator); the simulator's Verilator-compatible
#                 mode is set by the tool make include
#   BG_TB_TAG     name of the build folder flavour (default: verilator)
#   BG_COVERAGE   1 adds line and branch coverage (Verilator only)
#   BG_TOP_F      file list of the design (default: rtl/top.f)
#   BG_TB_OUT     build folder (default: build/top-<tag>-<build>)
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
build=${1:-default}
case $build in
  default) param=0 ;;
  reduced) param=1 ;;
  *) echo "build.sh: unknown build $build" >&2; exit 2 ;;
esac
verilate=${BG_VERILATE:-verilator}
tag=${BG_TB_TAG:-verilator}
topf=${BG_TOP_F:-rtl/top.f}
out=${BG_TB_OUT:-build/top-$tag-$build}
[ "${BG_COVERAGE:-0}" = 1 ] && out=$out-cov
mkdir -p "$out"
[ -f "$topf" ] || { echo "build.sh: $topf not found" >&2; exit 1; }

cov=""
[ "${BG_COVERAGE:-0}" = 1 ] && cov="--coverage-line --coverage-user"

# one build at a time per folder, so parallel tests share it
exec 9>"$out/.lock"
flock 9
# Verilator's -O3 and -O3 on the generated fast path run the long targets about a fifth faster.
# X assignments stay randomised (the fast setting measured no quicker), and --threads is left
# out because CI fills every core with split runs already.
# shellcheck disable=SC2086
$verilate --cc --exe --build -j 2 -O3 \
  --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style $cov \
  --top-module bg_tb -GBUILD=$param \
  -CFLAGS "-O2 -std=c++17 -DBG_TB_BUILD=$param -I$root/dv/top -I$root/dv/model -I$root/dv/synth" \
  -f "$topf" dv/top/bg_tb.sv \
  $(ls dv/top/tests*.cpp) dv/top/tb_env.cpp dv/synth/bg_synth.cpp $(ls dv/model/*.cpp | grep -v "/test_") \
  -MAKEFLAGS "OPT_FAST=-O3 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
  -Mdir "$out/obj" -o bg_tb_sim > "$out/build.log" 2>&1 || {
  tail -30 "$out/build.log" >&2
  echo "build.sh: build failed, log in $out/build.log" >&2
  exit 1
}
echo "$out/obj/bg_tb_sim"

#!/bin/sh
# Builds the top-level C++ harness at the layout configuration: build.sh NETLIST|rtl [OUT]
#   NETLIST      a gate-level netlist of bg_top synthesized at fold depth 1,024, run with the kit's
#                cell models and the project's macro models
#   rtl          the RTL at the same configuration, for comparison
#   BG_VERILATE  verilating command (default: verilator); the make include sets the simulator's
#                Verilator-compatible mode for the netlist
#   BG_TB_TAG    build folder flavour (default: verilator)
# The harness selects the layout configuration with BUILD=2 on both the wrapper and the model.
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
source=$1
[ "$source" = rtl ] || source=$(realpath "$source")
cd "$root"
verilate=${BG_VERILATE:-verilator}
tag=${BG_TB_TAG:-verilator}

# Design files
if [ "$source" = rtl ]; then
  out=${2:-build/netlist/harness-$tag-rtl}
  mkdir -p "$out"
  list=rtl/top.f
  extra="--assert"
  binary=bg_tb_rtl
else
  [ -f "$source" ] || { echo "build.sh: netlist $source not found" >&2; exit 1; }
  out=${2:-build/netlist/harness-$tag}
  mkdir -p "$out"
  cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
  list=$out/files.f
  {
    echo rtl/bg_pkg.sv
    for family in AO INVBUF OA SEQ SIMPLE; do
      set -- "$cells"/asap7sc7p5t_${family}_RVT_TT_*.v
      [ -f "$1" ] || { echo "build.sh: no $family cell models in $cells" >&2; exit 1; }
      echo "$1"
    done
    echo "$cells/empty.v"
    cat rtl/lib/macros/models.f
    echo "$source"
  } > "$list.new"
  # an unchanged list keeps its time stamp, so an unchanged build is not verilated again
  if cmp -s "$list.new" "$list"; then rm "$list.new"; else mv "$list.new" "$list"; fi
  # The netlist's bg_top has no CFG parameter, so the wrapper's override finds no match
  extra="-Wno-PINNOTFOUND"
  binary=bg_tb_netlist
fi

# The generated code of a netlist is large, so the C++ is built at -O2 without link-time
# optimisation; the RTL comparison build takes the same options. Lint and style warnings are
# left out and no warning stops the build, because make lint checks the RTL and the netlist and
# the kit's cell models are not ours to change.
exec 9>"$out/.lock"
flock 9
# shellcheck disable=SC2086
$verilate --cc --exe --build -j "${JOBS:-2}" \
  --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style $extra \
  --top-module bg_tb -GBUILD=2 \
  -CFLAGS "-std=c++17 -DBG_TB_BUILD=2 -I$root/dv/top -I$root/dv/model -I$root/dv/synth" \
  -f "$list" dv/top/bg_tb.sv \
  $(ls dv/top/tests*.cpp) dv/top/tb_env.cpp dv/synth/bg_synth.cpp $(ls dv/model/*.cpp | grep -v "/test_") \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
  -Mdir "$out/obj" -o "$binary" > "$out/build.log" 2>&1 || {
  tail -30 "$out/build.log" >&2
  echo "build.sh: build failed, log in $out/build.log" >&2
  exit 1
}
echo "$out/obj/$binary"

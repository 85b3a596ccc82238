#!/bin/sh
# Builds the top-level harness: build.sh default|reduced [NAME]
#   NAME          prints PASS NAME when the build succeeds, for the test runner
#   BG_VERILATE   verilating command (default: verilator); the simulator's Verilator-compatible
#                 mode is set by the tool make include
#   BG_TB_TAG     name of the build folder flavour (default: verilator)
#   BG_COVERAGE   1 adds line and branch coverage (Verilator only)
#   BG_TOP_F      file list of the design (default: rtl/top.f)
#   BG_TB_OUT     build folder (default: build/top-<tag>-<build>)
#   BG_TB_LIB     folder of the objects that every build shares (default: build/top-harness)
#   BG_JOBS       compile jobs (default: 0, every core)
#   BG_PGO        0 builds the plain Verilator harness once, without the profile (default: 1)
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
build=${1:-default}
name=${2:-}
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

jobs=${BG_JOBS:-0}
lib=${BG_TB_LIB:-build/top-harness}

cov=""
[ "${BG_COVERAGE:-0}" = 1 ] && cov="--coverage-line --coverage-user"

# shared objects first, one build at a time
mkdir -p "$lib"
(
  flock 8
  make -s -f dv/top/harness.mk OUT="$lib" -j "$( [ "$jobs" = 0 ] && nproc || echo "$jobs")" \
    > "$lib/build.log" 2>&1
) 8>"$lib/.lock" || {
  tail -30 "$lib/build.log" >&2
  echo "build.sh: shared harness objects failed, log in $lib/build.log" >&2
  exit 1
}

# one build at a time per folder, so parallel tests share it
exec 9>"$out/.lock"
flock 9

# The design is not told about the shared objects, so a change to one of them must relink it
if [ -f "$out/obj/bg_tb_sim" ] && [ -n "$(find "$lib" -name '*.o' -newer "$out/obj/bg_tb_sim")" ]; then
  rm -f "$out/obj/bg_tb_sim"
fi

# The optimisation levels go to make only: flags in -CFLAGS come after them on every compile line
# and would override them. Link-time optimisation across the design and the runtime library
# measured about 15 % less CPU per run. The code that runs once at start-up is not optimised,
# because at -O1 the coverage build spent about six minutes of one core on the function that
# registers its 6,900 points. X assignments stay randomised (the fast setting measured no
# quicker), and --threads is left out because CI fills every core with runs already.
# Lint and style warnings are off because make lint checks the RTL with -Wall and the harness is
# testbench code.
verilate_build() {
  # shellcheck disable=SC2086
  $verilate --cc --exe --build -j "$jobs" -O3 \
    --assert --x-initial unique --x-assign unique \
    -Wno-fatal -Wno-lint -Wno-style $cov \
    --top-module bg_tb -GBUILD=$param \
    -CFLAGS "-std=c++17 -flto=auto -DBG_TB_BUILD=$param -I$root/dv/top -I$root/dv/model -I$root/dv/synth $1" \
    -LDFLAGS "-flto=auto $1" \
    -f "$topf" dv/top/bg_tb.sv dv/top/tests.cpp dv/top/tb_env.cpp $(cat "$lib/objects.txt") \
    -MAKEFLAGS "OPT_FAST=-O3 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
    -Mdir "$out/obj" -o bg_tb_sim > "$out/build.log" 2>&1 || {
    tail -30 "$out/build.log" >&2
    echo "build.sh: build failed, log in $out/build.log" >&2
    exit 1
  }
}

# The plain Verilator harness is built twice, guided by a profile of two short runs: an
# instrumented build, 800,000 cycles each of 32 tracking slots and of an acquisition beside
# tracking, then the build that uses the profile. It measured 27 to 41 % less CPU per run, with
# the same results. Both builds must use one object folder, because the profile files are named
# after the objects' paths. BG_PGO=0 builds once, as the coverage harness and the simulator's
# build always do.
pgo=${BG_PGO:-1}
[ -n "$cov" ] && pgo=0
[ "$verilate" = verilator ] || pgo=0
if [ "$pgo" = 1 ]; then
  bin=$out/obj/bg_tb_sim
  if [ -f "$bin" ] && [ -f "$out/obj/pgo.done" ] &&
    [ -z "$(find rtl dv/top dv/model dv/synth "$topf" -type f \( -name '*.sv' -o -name '*.f' \
      -o -name '*.cpp' -o -name '*.h' -o -name build.sh \) -newer "$bin" | head -n 1)" ] &&
    [ -z "$(find "$lib" -name '*.o' -newer "$bin" | head -n 1)" ]; then
    echo "$bin"
    [ -z "$name" ] || echo "PASS $name"
    exit 0
  fi
  case $out in
    /*) profile=$out/profile ;;
    *) profile=$root/$out/profile ;;
  esac
  rm -rf "$out/obj" "$profile"
  verilate_build "-fprofile-generate -fprofile-update=single -fprofile-dir=$profile"
  mv "$bin" "$out/train"
  # side by side, because the build holds several job slots; the watchdog ends each run, so its
  # verdict is not a result
  for run in "top_slots32_ecd 91" "top_acq_while_tracking 45"; do
    set -- $run
    "$out/train" "$1" +seed+"$2" +verilator+rand+reset+2 +verilator+seed+"$2" +watchdog+800000 \
      > "$out/train-$1.log" 2>&1 &
  done
  wait || true
  if [ -z "$(find "$profile" -name '*.gcda' 2>/dev/null | head -n 1)" ]; then
    echo "build.sh: the training runs left no profile, logs in $out/train-*.log" >&2
    exit 1
  fi
  rm -rf "$out/obj" "$out/train"
  verilate_build "-fprofile-use -fprofile-partial-training -Wno-missing-profile -fprofile-dir=$profile"
  touch "$out/obj/pgo.done"
else
  verilate_build ""
fi
echo "$out/obj/bg_tb_sim"
[ -z "$name" ] || echo "PASS $name"

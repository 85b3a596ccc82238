#!/bin/sh
# Builds if needed and runs one top-level test: run.sh default|reduced TEST [SEED] [+plusargs]
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$1
test=$2
seed=${3:-1}
[ $# -ge 3 ] && shift 3 || shift $#
# The accuracy targets take hundreds of millions of cycles, so they always use the Verilator build,
# which runs them about 17 times faster than the simulator's build. A Verilator harness already
# chosen is kept, so CI builds one harness per build.
case $test in
  target_*)
    if [ "${BG_VERILATE:-verilator}" != verilator ]; then
      export BG_VERILATE=verilator BG_TB_TAG=verilator
    fi
    ;;
esac
bin=$("$root/dv/top/build.sh" "$build")
# a run that ends before writing its data must not leave an earlier run's file behind
if [ "${BG_COVERAGE:-0}" = 1 ]; then
  covdir=${BG_COVERAGE_DIR:-$root/build/coverage/data}
  mkdir -p "$covdir"
  export BG_COVERAGE_FILE="$covdir/$test-$build-$seed.dat"
  rm -f "$BG_COVERAGE_FILE"
fi
exec "$bin" "$test" +seed+"$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@"

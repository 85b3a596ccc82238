#!/bin/bash
# Library CORDIC against the model's CORDIC, in the configurations tracking, the data-pulse unit and
# the notch bank use
set -e
out=build/model/cordic_rtl
mkdir -p "$out"
g++ -O2 -std=c++17 -Idv/model -o "$out/vectors" dv/model/test_cordic_rtl.cpp dv/model/bg_cordic.cpp
for cfg in "16 16 16" "32 16 16" "32 16 14" "32 24 24"; do
  read -r in_w angle_w iter <<<"$cfg"
  dir="$out/w${in_w}_a${angle_w}_i${iter}"
  mkdir -p "$dir"
  "$out/vectors" gen $in_w $angle_w $iter "$dir"
  # make lint checks the library RTL, so this bench build leaves lint and style warnings out
  verilator --binary -Wno-fatal -Wno-lint -Wno-style --timing -f rtl/lib.f dv/model/cordic_rtl_tb.sv \
    --top-module cordic_rtl_tb -GIN_W=$in_w -GANGLE_W=$angle_w -GITER=$iter -Mdir "$dir/obj" \
    >"$dir/build.log" 2>&1 || { echo "FAIL model_cordic_rtl: build failed for $cfg"; exit 1; }
  (cd "$dir" && ./obj/Vcordic_rtl_tb +in=in.txt +out=out.txt >run.log 2>&1)
  "$out/vectors" check $in_w $angle_w $iter "$dir" || exit 1
done
echo "PASS model_cordic_rtl"

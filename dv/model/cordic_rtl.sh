#!/bin/bash
# Library CORDIC against the model's CORDIC, in the two configurations tracking uses
set -e
out=build/model/cordic_rtl
mkdir -p "$out"
g++ -O2 -std=c++17 -Idv/model -o "$out/vectors" dv/model/test_cordic_rtl.cpp dv/model/bg_cordic.cpp
for in_w in 16 32; do
  dir="$out/w$in_w"
  mkdir -p "$dir"
  "$out/vectors" gen $in_w 16 16 "$dir"
  verilator --binary -Wno-fatal -Wno-lint -Wno-style --timing -f rtl/lib.f dv/model/cordic_rtl_tb.sv \
    --top-module cordic_rtl_tb -GIN_W=$in_w -Mdir "$dir/obj" >"$dir/build.log" 2>&1 ||
    { echo "FAIL model_cordic_rtl: build failed for IN_W $in_w"; exit 1; }
  (cd "$dir" && ./obj/Vcordic_rtl_tb +in=in.txt +out=out.txt >run.log 2>&1)
  "$out/vectors" check $in_w 16 16 "$dir" || exit 1
done
echo "PASS model_cordic_rtl"

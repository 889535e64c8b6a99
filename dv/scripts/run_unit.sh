#!/usr/bin/env bash
# Build and run the unit testbenches of one unit group with Verilator
# usage: run_unit.sh GROUP RTL_DIR BUILD_DIR    (GROUP: probe ec tail front dfe regs)
set -euo pipefail
group=$1
rtl=$(cd "$2" && pwd)
build=$3
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$build"

flags=(--binary --timing --assert -O2 --x-initial unique --x-assign unique -Wno-fatal -Wno-lint
  -Wno-style -Wno-TIMESCALEMOD --timescale 1ns/1ps "+incdir+$rtl" -CFLAGS "-I$root/sw")

# build TOP from RTL units and testbench files, then run it once per argument set
run() {
  local top=$1 units=$2 tb=$3
  shift 3
  local sources=("$rtl/hek_pkg.sv")
  local unit
  [[ $units == *ec* ]] && sources+=("$rtl/hek_ec_pkg.sv")
  for unit in $units; do sources+=("$rtl/hek_$unit.sv"); done
  for file in $tb; do sources+=("$root/$file"); done
  verilator "${flags[@]}" --top-module "$top" -Mdir "$build/$top" -o "$top" "${sources[@]}" \
    > "$build/$top.build.log" 2>&1 || { tail -20 "$build/$top.build.log"; echo "BUILD FAILED $top"; exit 2; }
  local args
  for args in "$@"; do
    # shellcheck disable=SC2086
    "$build/$top/$top" +verilator+rand+reset+2 $args > "$build/$top.run.log" 2>&1 ||
      { tail -5 "$build/$top.run.log"; echo "FAIL $top $args"; exit 1; }
    echo "PASS $top $args"
  done
}

case $group in
  probe)
    run hek_probe_tb "probe" "dv/unit/probe/hek_probe_tb.sv" "+verilator+seed+7 +test=all" ;;
  ec)
    run tb_ec "lanes ecctl ectail ffe" "dv/unit/ec/tb_ec.sv" \
      "+seed=1 +latency=3 +dc=-500" "+seed=7 +latency=1 +window=0 +dc=900" ;;
  tail)
    run hek_ectail_tb "ectail" "dv/unit/tail/hek_ectail_tb.sv" \
      "+seed=1 +verilator+seed+1" "+seed=2 +verilator+seed+2" ;;
  front)
    run hek_rxfront_tb "rxfront" "dv/unit/front/hek_rxfront_tb.sv" "+verilator+seed+1" \
      "+SEED=2 +verilator+seed+2 +spacing" "+SEED=3 +verilator+seed+3 +spacing"
    run hek_ffe_tb "ffe" "dv/unit/front/hek_ffe_tb.sv" "+verilator+seed+1" ;;
  dfe)
    run hek_dfe_tb "dfe" "dv/unit/dfe/hek_dfe_tb.sv" "+SEED=1 +verilator+seed+1" "+SEED=4 +verilator+seed+4"
    run hek_timing_tb "timing" "dv/unit/dfe/hek_timing_tb.sv" "+SEED=1 +verilator+seed+1" ;;
  regs)
    run tb_hek_regs "regs" "dv/unit/regs/tb_hek_regs.sv dv/unit/regs/hek_regs_map.c" "+verilator+seed+5" ;;
  *)
    echo "unknown unit group $group"; exit 2 ;;
esac

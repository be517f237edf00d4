#!/bin/bash
# Szolnok-BF slow-corner timing of one unit of the stitched full synthesis

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
unit=$1
units_dir=$(realpath -m "${2:-$root/build/synth/szb_top/units}")
config=${SYNTH_CONFIG:-$root/syn/config.mk}
memory_gb=${SYNTH_MEMORY_GB:-8}

# Units mapped once and shared below another unit
case $unit in
  szb_cdly) parts="szb_cdly_elem szb_cdly" ;;
  szb_fdly_slice) parts="szb_fdly_interp szb_fdly_slice" ;;
  szb_fdly) parts="szb_fdly_interp szb_fdly_slice szb_fdly" ;;
  *) parts=$unit ;;
esac

ulimit -v $((memory_gb * 1024 * 1024))
work=$units_dir/$unit/timing
rm -rf "$work"
mkdir -p "$work"

# Stitch the unit with the blocks below it
netlists=()
stats=()
for part in $parts; do
  netlists+=("$units_dir/$part/results/asap7/szolnok_bf/base/1_2_yosys.v")
  stats+=(--stat "$units_dir/$part/reports/asap7/szolnok_bf/base/synth_stat.txt")
done
python3 "$root/syn/stitch.py" --out "$work/unit.v" "${netlists[@]}"

# Time it alone, with the input and output delays of the constraints, in
# OpenSTA from the netlist as for the whole top
echo "[synth] timing $unit alone (log $work/sta.log)"
export SZB_STA_DIR="$work/sta"
mkdir -p "$SZB_STA_DIR"
libs=$(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" DESIGN_NAME="$unit" WORK_HOME="$work" \
  print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p') || libs=""
if [ -z "$libs" ]; then
  echo "[synth] FAIL: no slow corner libraries from the flow"
  exit 1
fi
start=$(date +%s)
if ! DESIGN_NAME=$unit SZB_STA_NETLIST="$work/unit.v" SZB_STA_LIBS="$libs" \
    SZB_STA_SDC="$root/syn/constraint.sdc" \
    sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$work/sta.log" 2>&1; then
  tail -20 "$work/sta.log"
  echo "[synth] FAIL: timing of $unit"
  exit 1
fi

# Check that the timing script ran to its end
if ! grep -q '^\[sta\] done' "$work/sta.log"; then
  tail -20 "$work/sta.log"
  echo "[synth] FAIL: timing of $unit stopped before its end"
  exit 1
fi
echo "[synth] timing of $unit done in $(($(date +%s) - start)) s"
python3 "$root/syn/report.py" --top "$unit" "${stats[@]}" --sta "$SZB_STA_DIR"

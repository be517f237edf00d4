#!/bin/bash
# Szolnok-BF layout of the reduced build, unit by unit

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=${PNR_TOP:-szb_top_reduced}
work=$(realpath -m "${PNR_WORK:-$root/build/pnr}")
memory_gb=${PNR_MEMORY_GB:-18}
cores=${PNR_CORES:-2}
jobs=${PNR_JOBS:-3}
config=${PNR_CONFIG:-$root/syn/config.mk}
netlist=${PNR_NETLIST:-}
stages=${PNR_STAGES:-synth floorplan place cts route finish}

# The reduced top is far past what routes here as one block, so each unit is
# cut from its synthesized netlist and laid out alone with the shared
# configuration and constraints, smallest first. The fine delay and the DMA
# are not kept as modules of the reduced top, so they are not in the list.
units=${PNR_UNITS-szb_seq szb_safe szb_sum szb_txbf szb_rxin szb_iqd szb_cfg szb_cdly szb_dgen}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "[pnr] FAIL: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi

# Keep the run inside its memory share
ulimit -v $((memory_gb * 1024 * 1024))
mkdir -p "$work"

flow() {
  local name=$1 home=$2
  shift 2
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" DESIGN_NAME="$name" \
    WORK_HOME="$home" NUM_CORES="$cores" "$@"
}

# Synthesize the reduced top, keeping its units as modules
if [ -z "$netlist" ]; then
  netlist=$work/synth/results/asap7/szolnok_bf/base/1_2_yosys.v
  echo "[pnr] synthesizing $top in $work/synth (log synth/synth.log)"
  mkdir -p "$work/synth"
  if ! flow "$top" "$work/synth" "$netlist" > "$work/synth/synth.log" 2>&1; then
    tail -20 "$work/synth/synth.log"
    echo "[pnr] FAIL: synthesis of $top"
    exit 1
  fi
fi

# Lay out one unit and time it at both corners
layout_unit() {
  local unit=$1
  local home=$work/units/$unit
  local begin stage corner
  mkdir -p "$home"
  ulimit -v $((memory_gb * 1024 * 1024 / jobs))
  python3 "$root/syn/extract_unit.py" --netlist "$netlist" --unit "$unit" \
    --out "$home/unit.v" > "$home/extract.log" 2>&1 || {
    cat "$home/extract.log"
    echo "[pnr] $unit: FAIL: not cut from the netlist"
    return 1
  }
  for stage in $stages; do
    echo "[pnr] $unit: $stage (log units/$unit/$stage.log)"
    begin=$(date +%s)
    if ! flow "$unit" "$home" SYNTH_NETLIST_FILES="$home/unit.v" "$stage" \
        > "$home/$stage.log" 2>&1; then
      tail -10 "$home/$stage.log"
      echo "[pnr] $unit: FAIL: $stage"
      return 1
    fi
    echo "[pnr] $unit: $stage done in $(($(date +%s) - begin)) s"
  done

  # Time the routed unit on its extracted parasitics
  mkdir -p "$home/corners"
  for corner in WC BC; do
    if ! SZB_PNR_DIR="$home/corners" flow "$unit" "$home" CORNERS="$corner" CORNER="$corner" \
        run RUN_SCRIPT="$root/syn/pnr_corner.tcl" > "$home/corner_$corner.log" 2>&1; then
      tail -10 "$home/corner_$corner.log"
      echo "[pnr] $unit: FAIL: timing at $corner"
      return 1
    fi
  done
  python3 "$root/syn/pnr_report.py" --work "$home" > "$home/report.txt" 2>&1 || true
  sed "s/^/[pnr] $unit: /" "$home/report.txt"
}

# Lay out the units, a few at a time
echo "[pnr] laying out $top unit by unit in $work/units ($jobs at a time)"
running=0
for unit in $units; do
  layout_unit "$unit" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n || true
    running=$((running - 1))
  fi
done
wait || true

# Summarize every unit, passing only when each one was laid out and met
status=0
echo "[pnr] summary of $top"
for unit in $units; do
  report=$work/units/$unit/report.txt
  if [ -f "$report" ]; then
    echo "  $unit: $(tail -1 "$report")"
    grep -q "PASS" "$report" || status=1
  else
    echo "  $unit: not laid out"
    status=1
  fi
done
echo "  szb_fdly, szb_dma and the top level logic: not laid out (not kept as modules)"
if [ "$status" -ne 0 ]; then
  echo "[pnr] FAIL: not every unit of $top was laid out and met"
  exit 1
fi
echo "[pnr] PASS"

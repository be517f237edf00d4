#!/bin/bash
# Szolnok-BF layout of the reduced build

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=${PNR_TOP:-szb_top_reduced}
work=$(realpath -m "${PNR_WORK:-$root/build/pnr}")
memory_gb=${PNR_MEMORY_GB:-20}
cores=${PNR_CORES:-6}
config=${PNR_CONFIG:-$root/syn/config.mk}
stages=${PNR_STAGES:-synth floorplan place cts route finish}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "[pnr] FAIL: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi

# Keep the run inside its memory share
ulimit -v $((memory_gb * 1024 * 1024))
mkdir -p "$work"

flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" DESIGN_NAME="$top" \
    WORK_HOME="$work" NUM_CORES="$cores" "$@"
}

# Run the flow stage by stage, so a failure names its stage
for stage in $stages; do
  echo "[pnr] $stage of $top in $work (log $stage.log)"
  start=$(date +%s)
  if ! flow "$stage" > "$work/$stage.log" 2>&1; then
    tail -20 "$work/$stage.log"
    echo "[pnr] FAIL: $stage of $top"
    exit 1
  fi
  echo "[pnr] $stage done in $(($(date +%s) - start)) s"
done

# Time the routed design at each corner on its extracted parasitics
export SZB_PNR_DIR="$work/corners"
rm -rf "$SZB_PNR_DIR"
mkdir -p "$SZB_PNR_DIR"
for corner in WC BC; do
  echo "[pnr] timing and power at $corner (log corner_$corner.log)"
  if ! flow CORNERS="$corner" CORNER="$corner" run RUN_SCRIPT="$root/syn/pnr_corner.tcl" \
      > "$work/corner_$corner.log" 2>&1; then
    tail -20 "$work/corner_$corner.log"
    echo "[pnr] FAIL: timing at $corner"
    exit 1
  fi
done

# Summarize
python3 "$root/syn/pnr_report.py" --work "$work"

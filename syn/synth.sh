#!/bin/bash
# Szolnok-BF synthesis and slow-corner timing

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=${SYNTH_TOP:-szb_top}
work=$(realpath -m "${SYNTH_WORK:-$root/build/synth/$top}")
memory_gb=${SYNTH_MEMORY_GB:-12}
cores=${SYNTH_CORES:-2}
config=${SYNTH_CONFIG:-$root/syn/config.mk}
timeout_s=${SYNTH_TIMEOUT:-0}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "[synth] FAIL: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi

# Keep the run inside its memory share
ulimit -v $((memory_gb * 1024 * 1024))
mkdir -p "$work"

flow() {
  timeout "$timeout_s" make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" DESIGN_NAME="$top" \
    WORK_HOME="$work" NUM_CORES="$cores" "$@"
}

# Synthesize
echo "[synth] synthesizing $top in $work (log synth.log)"
start=$(date +%s)
if ! flow synth > "$work/synth.log" 2>&1; then
  tail -20 "$work/synth.log"
  echo "[synth] FAIL: synthesis of $top"
  exit 1
fi
echo "[synth] synthesis done in $(($(date +%s) - start)) s"

# Time at the slow corner
echo "[synth] timing $top at the slow corner (log sta.log)"
export SZB_STA_DIR="$work/sta"
rm -rf "$SZB_STA_DIR"
mkdir -p "$SZB_STA_DIR"
if ! flow run RUN_SCRIPT="$root/syn/sta.tcl" > "$work/sta.log" 2>&1; then
  tail -20 "$work/sta.log"
  echo "[synth] FAIL: timing of $top"
  exit 1
fi

# Summarize
python3 "$root/syn/report.py" --top "$top" \
  --stat "$work/reports/asap7/szolnok_bf/base/synth_stat.txt" --sta "$SZB_STA_DIR"

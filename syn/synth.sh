#!/bin/bash
# Szolnok-BF synthesis and slow-corner timing

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=${SYNTH_TOP:-szb_top}
work=$(realpath -m "${SYNTH_WORK:-$root/build/synth/$top}")
memory_gb=${SYNTH_MEMORY_GB:-12}
cores=${SYNTH_CORES:-2}
jobs=${SYNTH_JOBS:-2}
config=${SYNTH_CONFIG:-$root/syn/config.mk}
timeout_s=${SYNTH_TIMEOUT:-0}
reuse=${SYNTH_REUSE:-0}
units_only=${SYNTH_UNITS_ONLY:-0}

# The full top does not fit in memory as one run, so its units are
# synthesized one by one, in stages split by "/", each unit with the units of
# the earlier stages left as black boxes, and the netlists are stitched under
# the top. The coarse delay element, the fine delay interpolator and slice
# have no per-instance parameters, so each is mapped once and shared.
default_units="szb_cdly_elem szb_fdly_interp szb_dgen szb_dma szb_sum szb_casc szb_safe szb_seq \
szb_rxin szb_cfg szb_txbf szb_iqd szb_cmp / szb_cdly szb_fdly_slice / szb_fdly"
# These hold black boxes, which have no area estimate, so they keep their
# whole hierarchy
boxing_units="szb_cdly szb_fdly_slice szb_fdly"
if [ "$top" = szb_top ]; then
  units=${SYNTH_UNITS-$default_units}
else
  units=${SYNTH_UNITS-}
fi

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "[synth] FAIL: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi

# Keep the run inside its memory share
ulimit -v $((memory_gb * 1024 * 1024))
mkdir -p "$work"
start=$(date +%s)

flow() {
  local name=$1 home=$2
  shift 2
  timeout "$timeout_s" make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" \
    DESIGN_NAME="$name" WORK_HOME="$home" NUM_CORES="$cores" "$@"
}

stat_of() {
  echo "$1/reports/asap7/szolnok_bf/base/synth_stat.txt"
}

netlist_of() {
  echo "$1/results/asap7/szolnok_bf/base/1_2_yosys.v"
}

# Synthesize one unit, leaving the given units as black boxes
synth_unit() {
  local name=$1 home=$2 boxes=$3
  local begin keep=() box_args=(SYNTH_BLACKBOXES="$boxes")
  begin=$(date +%s)
  mkdir -p "$home"

  # Take the netlist of an earlier run when asked to, once that run ends
  if [ "$reuse" = 1 ]; then
    while pgrep -f "WORK_HOME=$(realpath "$home") " > /dev/null; do
      sleep 30
    done
  fi
  if [ "$reuse" = 1 ] && [ -f "$(netlist_of "$home")" ] && [ -f "$(stat_of "$home")" ]; then
    echo "[synth] $name taken from the earlier run in $home"
    return 0
  fi
  if [ "$name" = "$top" ] || [[ " $boxing_units " == *" $name "* ]]; then
    keep=(SYNTH_MINIMUM_KEEP_SIZE=)
  fi
  # Several units take type parameters, which the frontend cannot leave as
  # black boxes, so the top level logic empties them after elaboration
  if [ "$name" = "$top" ]; then
    box_args=(SYNTH_CANONICALIZE_TCL="$root/syn/glue_boxes.tcl" SZB_GLUE_BOXES="$boxes")
  fi
  if ! (ulimit -v $((memory_gb * 1024 * 1024 / jobs)) &&
    flow "$name" "$home" "${box_args[@]}" "${keep[@]}" "$(netlist_of "$home")" \
      > "$home/synth.log" 2>&1); then
    tail -20 "$home/synth.log"
    echo "[synth] FAIL: synthesis of $name"
    return 1
  fi
  echo "[synth] $name done in $(($(date +%s) - begin)) s"
}

stats=()
boxes=""
if [ -n "$units" ]; then
  # Synthesize the units, a few at a time
  echo "[synth] synthesizing $top unit by unit in $work/units ($jobs at a time)"
  boxes=""
  stage=""
  running=0
  failed=0
  for unit in $units /; do
    if [ "$unit" != / ]; then
      echo "[synth] synthesizing $unit (log units/$unit/synth.log)"
      synth_unit "$unit" "$work/units/$unit" "$boxes" &
      stage="$stage $unit"
      running=$((running + 1))
    fi
    # Finish a stage before the next one boxes its units
    if [ "$unit" = / ] || [ "$running" -ge "$jobs" ]; then
      while [ "$running" -gt 0 ] && { [ "$unit" = / ] || [ "$running" -ge "$jobs" ]; }; do
        wait -n || failed=1
        running=$((running - 1))
      done
    fi
    if [ "$unit" = / ]; then
      boxes="$boxes$stage"
      stage=""
    fi
  done
  if [ "$failed" -ne 0 ]; then
    echo "[synth] FAIL: a unit of $top did not synthesize"
    exit 1
  fi

  # Stop before the top level logic when asked to, so that a later run with
  # SYNTH_REUSE=1 takes these netlists
  if [ "$units_only" = 1 ]; then
    echo "[synth] units synthesized in $(($(date +%s) - start)) s, top level not synthesized or timed"
    exit 0
  fi

  # Synthesize the top level logic around the units
  synth_unit "$top" "$work/glue" "$boxes"

  # Stitch the netlists
  netlists=()
  for unit in $boxes; do
    netlists+=("$(netlist_of "$work/units/$unit")")
    stats+=(--stat "$(stat_of "$work/units/$unit")")
  done
  netlists+=("$(netlist_of "$work/glue")")
  stats+=(--stat "$(stat_of "$work/glue")")
  echo "[synth] stitching ${#netlists[@]} netlists under $top"
  python3 "$root/syn/stitch.py" --out "$work/stitched.v" "${netlists[@]}"
else
  # Synthesize
  echo "[synth] synthesizing $top in $work (log synth.log)"
  if ! flow "$top" "$work" synth > "$work/synth.log" 2>&1; then
    tail -20 "$work/synth.log"
    echo "[synth] FAIL: synthesis of $top"
    exit 1
  fi
  stats+=(--stat "$(stat_of "$work")")
fi
echo "[synth] synthesis done in $(($(date +%s) - start)) s"

# Time at the slow corner. OpenSTA reads the stitched netlist alone, without
# the layout views and the design database that the flow builds, so that the
# whole top fits in the memory share of the run.
echo "[synth] timing $top at the slow corner (log sta.log)"
export SZB_STA_DIR="$work/sta"
rm -rf "$SZB_STA_DIR"
mkdir -p "$SZB_STA_DIR"
if [ -n "$units" ]; then
  libs=$(flow "$top" "$work" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p') || libs=""
  if [ -z "$libs" ]; then
    echo "[synth] FAIL: no slow corner libraries from the flow"
    exit 1
  fi
  run_sta() {
    DESIGN_NAME=$top SZB_STA_NETLIST="$work/stitched.v" SZB_STA_LIBS="$libs" \
      SZB_STA_SDC="$root/syn/constraint.sdc" timeout "$timeout_s" \
      sta -no_init -no_splash -threads "$cores" -exit "$root/syn/sta.tcl"
  }
else
  run_sta() {
    flow "$top" "$work" run RUN_SCRIPT="$root/syn/sta.tcl"
  }
fi
if ! run_sta > "$work/sta.log" 2>&1 || ! grep -q '^\[sta\] done' "$work/sta.log"; then
  tail -20 "$work/sta.log"
  echo "[synth] FAIL: timing of $top"
  exit 1
fi
echo "[synth] synthesis and timing done in $(($(date +%s) - start)) s"

# Summarize
status=0
python3 "$root/syn/report.py" --top "$top" "${stats[@]}" --sta "$SZB_STA_DIR" || status=$?

# Time each unit alone as well, with the input and output delays of the
# constraints on its own ports
for unit in $boxes; do
  case $unit in
    szb_cdly_elem | szb_fdly_interp | szb_fdly_slice) continue ;;
  esac
  # Take a finished timing of the same netlist when reusing
  timing=$work/units/$unit.timing.txt
  if [ "$reuse" = 1 ] && [ "$timing" -nt "$(netlist_of "$work/units/$unit")" ] &&
    grep -q "worst setup slack" "$timing"; then
    echo "[synth] $unit: timing taken from the earlier run in $timing"
    grep "worst setup slack\|FAIL\|PASS" "$timing" | sed "s/^/[synth] $unit: /"
    if grep -q FAIL "$timing"; then
      status=1
    fi
    continue
  fi
  bash "$root/syn/time_unit.sh" "$unit" "$work/units" > "$work/units/$unit.timing.txt" 2>&1 ||
    status=1
  grep "worst setup slack\|FAIL\|PASS" "$work/units/$unit.timing.txt" | sed "s/^/[synth] $unit: /"
done
exit "$status"

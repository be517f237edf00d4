#!/bin/bash
# Szolnok-BF gate-level runs of the reduced netlist

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
case_file=$(realpath "${GLS_CASE:-$root/dv/tests/cases/linear16.json}")
work=$(realpath -m "${GLS_WORK:-$root/build/gls}")
netlist=$(realpath -m "${GLS_NETLIST:-$root/build/pnr/synth/results/asap7/szolnok_bf/base/1_2_yosys.v}")
x_cycles=${GLS_X_CYCLES:-200}
timeout_s=${GLS_TIMEOUT:-3600}
build_jobs=${BUILD_JOBS:-2}
unit_opt=${GLS_UNIT_OPT:--O0}
steps=${GLS_STEPS:-icarus verilator}
parallel=${GLS_PARALLEL:-0}
# Modules inside a unit that are compiled apart from it, because the unit
# would not compile whole in the memory of the run
nested_units=${GLS_NESTED_UNITS:-szb_valid}

# Peak memory in MB from a report of /usr/bin/time -v
peak_mb() {
  awk '/Maximum resident set size/ { printf "%d", $NF / 1024 }' "$1"
}

cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$cells" ]; then
  echo "[gls] FAIL: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi
if [ ! -f "$netlist" ]; then
  echo "[gls] FAIL: no reduced netlist at $netlist (run make pnr, or set GLS_NETLIST)"
  exit 1
fi
name=$(python3 -c "import json, sys; print(json.load(open(sys.argv[1]))['name'])" "$case_file")
build=$(python3 -c "import json, sys; print(json.load(open(sys.argv[1]))['build'])" "$case_file")
if [ "$build" != reduced ]; then
  echo "[gls] FAIL: $name is a $build case, and the netlist is the reduced build"
  exit 1
fi
run_dir=$work/runs/$name
mkdir -p "$work" "$run_dir"
cd "$root"

# Record the RTL that the netlist was synthesized from, which make pnr names
# beside its flow folder, so that the replay compares the netlist with its own
# RTL. GLS_RTL names another commit, or the worktree.
rtl_file=$(dirname "$netlist")/../../../../rtl.txt
rtl_record=${GLS_RTL:-}
if [ -z "$rtl_record" ]; then
  if [ -f "$rtl_file" ] && [ "$(wc -w < "$rtl_file")" -eq 1 ]; then
    rtl_record=$(head -1 "$rtl_file")
  else
    echo "[gls] the RTL of the netlist is $(head -1 "$rtl_file" 2> /dev/null || echo "not recorded")," \
      "so the RTL run takes the RTL of the worktree"
    rtl_record=worktree
  fi
fi
if [ "$rtl_record" = worktree ]; then
  source_dir=$root
  rtl_label="the worktree"
  if [ -n "$(git status --porcelain -- rtl)" ]; then rtl_label="the worktree with uncommitted changes"; fi
else
  commit=$(git rev-parse --short "$rtl_record^{commit}" 2> /dev/null) || {
    echo "[gls] FAIL: the RTL commit $rtl_record of the netlist is not in this repository"
    exit 1
  }
  rtl_label=$commit
  if git diff --quiet "$commit" -- rtl && [ -z "$(git status --porcelain -- rtl)" ]; then
    source_dir=$root
  else
    # Take the RTL of that commit beside the testbench of the worktree
    source_dir=$work/rtl/$commit
    if [ ! -d "$source_dir/rtl" ]; then
      rm -rf "$source_dir" "$source_dir.tmp"
      mkdir -p "$source_dir.tmp"
      git archive "$commit" rtl | tar -x -C "$source_dir.tmp"
      mv "$source_dir.tmp" "$source_dir"
    fi
    ln -sfn "$root/dv" "$source_dir/dv"
    rtl_label="$commit (taken into $source_dir, because the RTL of the worktree differs)"
  fi
fi
echo "[gls] netlist $netlist, case $name, RTL $rtl_label"

record_run() {
  # Build the case inputs
  echo "[gls] building the inputs of $name in $run_dir"
  python3 -m dv.model.build_case "$case_file" "$run_dir" > "$run_dir/build_case.log" 2>&1 || {
    tail -20 "$run_dir/build_case.log"
    echo "[gls] FAIL: inputs of $name"
    return 1
  }

  # Build the RTL testbench with the port recorder, its largest files at -O0
  # as in the testbench build
  tb=$work/tb_record
  sources="$(cd "$source_dir" && find rtl dv/tb -name '*.sv' -o -name '*.f' | sort) dv/gls/szb_gls_record.sv
    dv/gls/szb_gls_bind.sv"
  if [ ! -x "$tb/szb_tb" ] || [ "$(cat "$tb/source.txt" 2> /dev/null)" != "$source_dir" ] ||
    [ -n "$(cd "$source_dir" && find $sources -newer "$tb/szb_tb" | head -1)" ]; then
    echo "[gls] building the recording RTL testbench (log $tb/build.log)"
    rm -f "$tb/szb_tb" "$tb/source.txt"
    mkdir -p "$tb"
    (cd "$source_dir" && verilator --binary --timing --assert -j "$build_jobs" --top-module szb_tb_top \
      --output-groups 0 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
      --timescale 1ps/1ps -O2 --Mdir "$tb/obj" -o ../szb_tb +define+SZB_REDUCED \
      -MAKEFLAGS "-f $root/dv/tb/compile.mk OPT_LARGE=-O0" \
      -f rtl/top/top.f -f dv/tb/tb.f dv/gls/szb_gls_record.sv dv/gls/szb_gls_bind.sv) \
      > "$tb/build.log" 2>&1 || {
      tail -20 "$tb/build.log"
      echo "[gls] FAIL: RTL testbench build"
      return 1
    }
    echo "$source_dir" > "$tb/source.txt"
  fi

  # Run the case on the RTL and record the ports
  echo "[gls] running $name on the RTL (log $run_dir/sim.log)"
  trace=$run_dir/trace.txt
  start=$(date +%s)
  mapfile -t plusargs < <(grep -v '^\s*$' "$run_dir/plusargs.txt")

  # Take the seed and the random start as the case runner does, so that the
  # netlist run can stay in step with this one
  mapfile -t -O "${#plusargs[@]}" plusargs < <(python3 -c "
import json, sys
tb = json.load(open(sys.argv[1])).get('tb', {})
seed = int(tb.get('seed', 1))
if not any(arg.startswith('+seed=') for arg in sys.argv[2:]):
    print(f'+seed={seed}')
if int(tb.get('random_init', 0)):
    print('+verilator+rand+reset+2')
    print(f'+verilator+seed+{seed}')
" "$case_file" "${plusargs[@]}")
  rm -f "$run_dir/lines.txt" "$trace"
  "$tb/szb_tb" "${plusargs[@]}" "+run_dir=$run_dir" "+gls_trace=$trace" > "$run_dir/sim.log" 2>&1 || true
  if ! grep -qx PASS "$run_dir/sim.log"; then
    tail -20 "$run_dir/sim.log"
    echo "[gls] FAIL: the RTL run of $name did not pass"
    return 1
  fi
  python3 -m dv.model.check_lines "$case_file" "$run_dir" > "$run_dir/check_lines.log" 2>&1 || {
    tail -20 "$run_dir/check_lines.log"
    echo "[gls] FAIL: the RTL lines of $name differ from the model"
    return 1
  }
  echo "[gls] RTL run passed in $(($(date +%s) - start)) s, $(grep -vc '^INPUTS\|^OUTPUTS' "$trace") cycles," \
    "$(grep -c '^LINE' "$run_dir/lines.txt") lines"

  # Every port of the netlist but the clock must be in the recording
  python3 dv/gls/check_ports.py "$netlist" --trace "$trace" > "$run_dir/check_ports.log" 2>&1 || {
    tail -20 "$run_dir/check_ports.log"
    echo "[gls] FAIL: the recording does not cover the ports of the netlist"
    return 1
  }
  sed 's/^/[gls] /' "$run_dir/check_ports.log"
  recorded=1
}

icarus_run() {
  # Compile the netlist for Icarus with the cell and RAM models. The sequential
  # cell models carry edge-sensitive specify paths that Icarus rejects, and the
  # run is zero-delay, so their specify blocks are dropped from a copy. Those
  # blocks also drive the delayed copies of the pins that the flop primitives
  # read, so the copy ties each delayed pin to its pin.
  echo "[gls] compiling the netlist for Icarus (log $work/compile.log)"
  sed '/^\s*specify/,/^\s*endspecify/d' "$cells"/asap7sc7p5t_SEQ_RVT_*.v |
    perl -pe 'if (/^(\s*)wire\s+(delayed_\w+(?:\s*,\s*delayed_\w+)*)\s*;/) {
      my $indent = $1;
      $_ .= join("", map { (my $pin = $_) =~ s/^delayed_//; "${indent}assign $_ = $pin;\n" }
        split(/\s*,\s*/, $2));
    }' > "$work/seq_cells.v"
  start=$(date +%s)
  /usr/bin/time -v -o "$work/compile.time" \
    iverilog -g2012 -o "$work/replay.vvp" -s szb_gls_replay dv/gls/szb_gls_replay.sv \
    dv/gls/szb_gls_ram.v dv/gls/fakeram_macros.v \
    $(ls "$cells"/*RVT*.v | grep -v _SEQ_) "$work/seq_cells.v" "$cells/empty.v" "$netlist" \
    > "$work/compile.log" 2>&1 || {
    tail -20 "$work/compile.log"
    echo "[gls] FAIL: netlist compile for Icarus"
    return 1
  }
  echo "[gls] compiled in $(($(date +%s) - start)) s, peak $(peak_mb "$work/compile.time") MB"

  # Replay the start of the recording on the netlist in Icarus, from X
  echo "[gls] replaying reset and $x_cycles cycles of $name on the netlist in Icarus, from X" \
    "(log $run_dir/replay.log)"
  start=$(date +%s)
  status=0
  /usr/bin/time -v -o "$run_dir/replay.time" \
    timeout "$timeout_s" vvp -n "$work/replay.vvp" "+trace=$trace" "+check_cycles=$x_cycles" \
    > "$run_dir/replay.log" 2>&1 || status=$?
  grep '^replay: [0-9]* \|^replay: cycle [0-9]* differs\|^replay: cycle [0-9]*, control\|^  output' \
    "$run_dir/replay.log" | head -40 || true
  echo "[gls] replay ran $(($(date +%s) - start)) s, peak $(peak_mb "$run_dir/replay.time") MB"
  if [ "$status" -eq 124 ]; then
    echo "[gls] FAIL: Icarus replay stopped by the ${timeout_s} s time limit"
  elif grep -qx PASS "$run_dir/replay.log"; then
    echo "[gls] Icarus from X: every control output known after reset, and $x_cycles cycles" \
      "after the reset release match the RTL run"
    replay_ok=1
  else
    grep -x 'FAIL.*' "$run_dir/replay.log" || echo "[gls] no verdict in the replay log"
    echo "[gls] FAIL: Icarus replay of $name on the netlist"
  fi
}

verilator_run() {
  # Every port of the netlist must be connected in the testbench wrapper
  python3 dv/gls/check_ports.py "$netlist" > "$work/check_ports.log" 2>&1 || {
    tail -20 "$work/check_ports.log"
    echo "[gls] FAIL: the testbench wrapper does not connect the ports of the netlist"
    return 1
  }
  sed 's/^/[gls] /' "$work/check_ports.log"

  # Cut the netlist into one file per unit, with the ports of each unit alone
  # for the files that instantiate it
  raw=$work/units_raw
  if [ -f "$raw/units.txt" ] && [ "$raw/units.txt" -nt "$netlist" ] &&
    [ "$raw/units.txt" -nt dv/gls/split_netlist.py ]; then
    echo "[gls] taking the units of the netlist from the last run in $raw"
  else
    echo "[gls] cutting the netlist into units (log $work/split.log)"
    rm -rf "$raw"
    # shellcheck disable=SC2086
    python3 dv/gls/split_netlist.py "$netlist" "$raw" --nested $nested_units > "$work/split.log" 2>&1 || {
      tail -20 "$work/split.log"
      rm -f "$raw/units.txt"
      echo "[gls] FAIL: cutting the netlist into units"
      return 1
    }
  fi
  mapfile -t units < "$raw/units.txt"
  echo "[gls] ${#units[@]} units: ${units[*]}"

  # Take the cell functions from the liberty files of the RVT cells at TT
  mkdir -p "$work/liberty"
  liberty=()
  for kind in AO OA INVBUF SIMPLE SEQ; do
    for file in "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_${kind}_RVT_TT_nldm_*.lib*; do
      plain=$work/liberty/$(basename "$file" .gz)
      case $file in
        *.gz) gunzip -c "$file" > "$plain" ;;
        *) cp "$file" "$plain" ;;
      esac
      liberty+=("$plain")
    done
  done
  if [ "${#liberty[@]}" -ne 5 ]; then
    echo "[gls] FAIL: found ${#liberty[@]} of the 5 liberty files of the RVT cells at TT"
    return 1
  fi

  # Write a unit as plain Verilog for Verilator, with the cell functions of
  # the liberty files in place of the cell models, whose sequential
  # primitives race in Verilator. The RAM macros and the units inside it
  # stay instances.
  mapped=$work/units_mapped
  mkdir -p "$mapped"
  map_unit() {
    local unit=$1 ports=() other start
    if [ -f "$mapped/$unit.v" ] && [ "$mapped/$unit.v" -nt "$raw/$unit.v" ] &&
      [ "$mapped/$unit.v" -nt dv/gls/map_unit.tcl ]; then
      echo "[gls] taking the mapped $unit from the last run"
      return 0
    fi
    for other in "${units[@]}"; do
      [ "$other" = "$unit" ] || ports+=("$raw/$other.ports.v")
    done
    echo "[gls] mapping the cells of $unit to their functions (log $mapped/$unit.log)"
    start=$(date +%s)
    rm -f "$mapped/$unit.v"
    GLS_UNIT=$unit GLS_UNIT_FILE=$raw/$unit.v GLS_PORTS="${ports[*]}" GLS_LIBERTY="${liberty[*]}" \
      GLS_OUT=$mapped/$unit.v.tmp /usr/bin/time -v -o "$mapped/$unit.time" \
      yosys -q -l "$mapped/$unit.log" -c dv/gls/map_unit.tcl > /dev/null 2>&1 || {
      tail -20 "$mapped/$unit.log"
      echo "[gls] FAIL: mapping of $unit"
      return 1
    }
    mv "$mapped/$unit.v.tmp" "$mapped/$unit.v"
    echo "[gls] $unit mapped in $(($(date +%s) - start)) s, peak $(peak_mb "$mapped/$unit.time") MB," \
      "$(awk '/Number of cells|cells$/ { value = $0 } END { print value }' "$mapped/$unit.log" | tr -s ' ')"
  }

  # Map the top level logic around the units
  map_unit szb_top_reduced || return 1

  # Compile each unit alone into a library with a Verilog wrapper, so that no
  # compile holds the whole netlist. The wrapper evaluates the unit on every
  # edge of its clock and reset and on every change of its other inputs, and
  # its registered outputs change after the edge, as a flop does. The C++ of
  # one unit compiles while the next is mapped and converted.
  libs=$work/units
  mkdir -p "$libs"
  wrappers=()
  lib_start=$(date +%s)
  compiling=""
  stale=()
  for unit in "${units[@]}"; do
    if [ -f "$libs/$unit/obj/lib$unit.a" ] && [ -f "$libs/$unit/converted" ] &&
      [ "$libs/$unit/obj/lib$unit.a" -nt "$libs/$unit/converted" ] &&
      [ "$libs/$unit/converted" -nt "$raw/$unit.v" ] &&
      grep -qx -- "$unit_opt" "$libs/$unit/opt.txt" 2> /dev/null; then
      echo "[gls] taking the library of $unit from the last run"
      wrappers+=("$libs/$unit/obj/$unit.sv")
    else
      stale+=("$unit")
    fi
  done
  for unit in "${stale[@]}" ""; do
    if [ -n "$unit" ]; then
      map_unit "$unit" || {
        wait
        return 1
      }
      if [ -f "$libs/$unit/converted" ] && [ "$libs/$unit/converted" -nt "$mapped/$unit.v" ]; then
        echo "[gls] taking the conversion of $unit from the last run"
        wrappers+=("$libs/$unit/obj/$unit.sv")
        unit_converted=1
      else
        unit_converted=0
      fi
    fi
    if [ -n "$unit" ] && [ "$unit_converted" -eq 0 ]; then
      echo "[gls] converting $unit (log $libs/$unit/verilate.log)"
      start=$(date +%s)
      rm -rf "${libs:?}/$unit"
      mkdir -p "$libs/$unit"
      /usr/bin/time -v -o "$libs/$unit/verilate.time" \
        verilator --cc --lib-create "$unit" --top-module "$unit" \
        --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -O2 \
        --Mdir "$libs/$unit/obj" "$mapped/$unit.v" dv/gls/fakeram_macros.v dv/gls/szb_gls_ram.v \
        "${wrappers[@]}" \
        > "$libs/$unit/verilate.log" 2>&1 || {
        tail -20 "$libs/$unit/verilate.log"
        echo "[gls] FAIL: conversion of $unit"
        wait
        return 1
      }
      wrappers+=("$libs/$unit/obj/$unit.sv")
      touch "$libs/$unit/converted"
      echo "[gls] $unit converted in $(($(date +%s) - start)) s," \
        "peak $(peak_mb "$libs/$unit/verilate.time") MB"
    fi

    # Finish the compile of the unit before
    if [ -n "$compiling" ]; then
      wait "$compile_pid" || {
        tail -20 "$libs/$compiling/compile.log"
        echo "[gls] FAIL: compile of $compiling"
        return 1
      }
      echo "[gls] $compiling compiled in $(($(date +%s) - compile_start)) s," \
        "peak $(peak_mb "$libs/$compiling/compile.time") MB"
      echo "$unit_opt" > "$libs/$compiling/opt.txt"
      compiling=""
    fi

    # Start the compile of this unit
    if [ -n "$unit" ]; then
      echo "[gls] compiling $unit at $unit_opt (log $libs/$unit/compile.log)"
      compile_start=$(date +%s)
      /usr/bin/time -v -o "$libs/$unit/compile.time" \
        make -C "$libs/$unit/obj" -f "V$unit.mk" -j "$build_jobs" \
        OPT_FAST="$unit_opt" OPT_SLOW=-O0 "lib$unit.a" > "$libs/$unit/compile.log" 2>&1 &
      compile_pid=$!
      compiling=$unit
    fi
  done
  echo "[gls] ${#stale[@]} of ${#units[@]} unit libraries compiled in $(($(date +%s) - lib_start)) s"

  # Put each library ahead of the libraries of the units nested in it, for
  # the linker
  dut_files=("$mapped/szb_top_reduced.v" "${wrappers[@]}")
  for ((index = ${#units[@]} - 1; index >= 0; index--)); do
    dut_files+=("$libs/${units[index]}/obj/lib${units[index]}.a")
  done

  # Run the whole case on the netlist in Verilator, through the case runner,
  # and check its lines and commits against the model. The testbench wrapper
  # compares every port with the recording of the RTL run in its run folder.
  echo "[gls] running $name on the netlist in Verilator (log $work/netlist/run_case.log)"
  mkdir -p "$work/netlist/tb_runs/$name"
  cp "$trace" "$work/netlist/tb_runs/$name/gls_trace.txt"
  start=$(date +%s)
  status=0
  SZB_GLS_NETLIST="${dut_files[*]}" BUILD_JOBS=$build_jobs /usr/bin/time -v -o "$work/netlist/run_case.time" \
    python3 dv/tests/run_case.py --build-root "$work/netlist" --timeout "$timeout_s" "$case_file" \
    > "$work/netlist/run_case.log" 2>&1 || status=$?
  grep -v '^  %Warning\|^  \s' "$work/netlist/run_case.log" |
    grep 'run_case: \|cycles [0-9]*, lines\|check_lines: [0-9]* of\|check_lines: PASS\|check_commit: PASS\|FAIL' |
    tail -30 || true
  echo "[gls] Verilator build and run took $(($(date +%s) - start)) s" \
    "(testbench build $(sed -n 's/^run_case: make: done (\([0-9]*\) s)/\1/p' "$work/netlist/run_case.log") s," \
    "simulation $(sed -n 's/^run_case: simulate: done (\([0-9]*\) s)/\1/p' "$work/netlist/run_case.log") s)," \
    "peak $(peak_mb "$work/netlist/run_case.time") MB"
  sim_log=$work/netlist/tb_runs/$name/sim.log
  compare=$(grep '^gls_top: [0-9]* cycles compared' "$sim_log" 2> /dev/null | tail -1 || true)
  grep '^gls_top: ' "$sim_log" 2> /dev/null | grep -v '^gls_top: [0-9]* cycles compared' | head -20 || true
  echo "[gls] ${compare:-no comparison with the RTL run in $sim_log}"
  recorded_cycles=$(grep -vc '^INPUTS\|^OUTPUTS' "$trace")
  if [ "$status" -ne 0 ] || ! grep -q "^run_case: PASS ($name)" "$work/netlist/run_case.log"; then
    echo "[gls] FAIL: $name on the netlist in Verilator"
  elif [ "$compare" != "gls_top: $recorded_cycles cycles compared with the RTL run, 0 with differing outputs, 0 with differing inputs, 0 past its end, recording read whole" ]; then
    echo "[gls] FAIL: the ports of the netlist in Verilator differ from the $recorded_cycles cycles of the RTL run"
  else
    case_ok=1
    echo "[gls] Verilator: $name passed on the netlist," \
      "$(grep -o 'cycles [0-9]*, lines published [0-9]*' "$work/netlist/run_case.log" | tail -1)," \
      "$(grep -o 'check_lines: [0-9]* of [0-9]* lines match the model' "$work/netlist/run_case.log" | tail -1)," \
      "every port equal to the RTL run in all $recorded_cycles cycles"
  fi
}

# Record the RTL run, which both runs compare with, then run the selected
# steps. With GLS_PARALLEL=1 the Icarus run goes on beside the Verilator run,
# and leaves its verdict in a file.
replay_ok=0
case_ok=0
recorded=0
icarus_pid=""
trace=$run_dir/trace.txt
record_run || true
if [ "$recorded" -ne 1 ]; then
  echo "[gls] FAIL: gate-level runs of $name, without a recording of the RTL run"
  exit 1
fi
if [[ " $steps " == *" icarus "* ]]; then
  if [ "$parallel" = 1 ]; then
    rm -f "$work/icarus.pass"
    (
      icarus_run || true
      if [ "$replay_ok" -eq 1 ]; then touch "$work/icarus.pass"; fi
    ) 2>&1 | sed -u 's/^\[gls\]/[gls icarus]/' &
    icarus_pid=$!
  else
    icarus_run || true
  fi
else
  echo "[gls] the Icarus run from X was not selected (GLS_STEPS), so it counts as failed"
fi
if [[ " $steps " == *" verilator "* ]]; then
  verilator_run || true
else
  echo "[gls] the Verilator run of the whole case was not selected (GLS_STEPS), so it counts as failed"
fi
if [ -n "$icarus_pid" ]; then
  wait "$icarus_pid" || true
  if [ -f "$work/icarus.pass" ]; then replay_ok=1; fi
fi

if [ "$replay_ok" -eq 1 ] && [ "$case_ok" -eq 1 ]; then
  echo "[gls] PASS: $name on the netlist"
  exit 0
fi
echo "[gls] FAIL: gate-level runs of $name"
exit 1

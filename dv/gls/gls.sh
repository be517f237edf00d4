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
echo "[gls] netlist $netlist, case $name"

# Build the case inputs
echo "[gls] building the inputs of $name in $run_dir"
python3 -m dv.model.build_case "$case_file" "$run_dir" > "$run_dir/build_case.log" 2>&1 || {
  tail -20 "$run_dir/build_case.log"
  echo "[gls] FAIL: inputs of $name"
  exit 1
}

# Build the RTL testbench with the port recorder
tb=$work/tb_record
sources="$(find rtl dv/tb -name '*.sv' -o -name '*.f' | sort) dv/gls/szb_gls_record.sv dv/gls/szb_gls_bind.sv"
if [ ! -x "$tb/szb_tb" ] || [ -n "$(find $sources -newer "$tb/szb_tb" | head -1)" ]; then
  echo "[gls] building the recording RTL testbench (log $tb/build.log)"
  mkdir -p "$tb"
  verilator --binary --timing --assert -j "$build_jobs" --top-module szb_tb_top \
    --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    --timescale 1ps/1ps -O2 --Mdir "$tb/obj" -o ../szb_tb +define+SZB_REDUCED \
    -f rtl/top/top.f -f dv/tb/tb.f dv/gls/szb_gls_record.sv dv/gls/szb_gls_bind.sv \
    > "$tb/build.log" 2>&1 || {
    tail -20 "$tb/build.log"
    echo "[gls] FAIL: RTL testbench build"
    exit 1
  }
fi

# Run the case on the RTL and record the ports
echo "[gls] running $name on the RTL (log $run_dir/sim.log)"
trace=$run_dir/trace.txt
start=$(date +%s)
mapfile -t plusargs < <(grep -v '^\s*$' "$run_dir/plusargs.txt")
rm -f "$run_dir/lines.txt" "$trace"
"$tb/szb_tb" "${plusargs[@]}" "+run_dir=$run_dir" +seed=1 "+gls_trace=$trace" \
  > "$run_dir/sim.log" 2>&1 || true
if ! grep -qx PASS "$run_dir/sim.log"; then
  tail -20 "$run_dir/sim.log"
  echo "[gls] FAIL: the RTL run of $name did not pass"
  exit 1
fi
python3 -m dv.model.check_lines "$case_file" "$run_dir" > "$run_dir/check_lines.log" 2>&1 || {
  tail -20 "$run_dir/check_lines.log"
  echo "[gls] FAIL: the RTL lines of $name differ from the model"
  exit 1
}
echo "[gls] RTL run passed in $(($(date +%s) - start)) s, $(($(wc -l < "$trace") - 1)) cycles," \
  "$(grep -c '^LINE' "$run_dir/lines.txt") lines"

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
iverilog -g2012 -o "$work/replay.vvp" -s szb_gls_replay dv/gls/szb_gls_replay.sv \
  dv/gls/szb_gls_ram.v dv/gls/fakeram_macros.v \
  $(ls "$cells"/*RVT*.v | grep -v _SEQ_) "$work/seq_cells.v" "$cells/empty.v" "$netlist" \
  > "$work/compile.log" 2>&1 || {
  tail -20 "$work/compile.log"
  echo "[gls] FAIL: netlist compile for Icarus"
  exit 1
}
echo "[gls] compiled in $(($(date +%s) - start)) s"

# Replay the start of the recording on the netlist in Icarus, from X
echo "[gls] replaying reset and $x_cycles cycles of $name on the netlist in Icarus, from X" \
  "(log $run_dir/replay.log)"
start=$(date +%s)
status=0
timeout "$timeout_s" vvp -n "$work/replay.vvp" "+trace=$trace" "+check_cycles=$x_cycles" \
  > "$run_dir/replay.log" 2>&1 || status=$?
grep '^replay: [0-9]* cycles\|^replay: [0-9]* write\|^replay: cycle [0-9]* differs\|^  output' \
  "$run_dir/replay.log" | head -40 || true
echo "[gls] replay ran $(($(date +%s) - start)) s"
replay_ok=0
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

# Flatten the netlist into plain Verilog for Verilator, with the cell
# functions of the liberty files in place of the cell models, whose
# sequential primitives race in Verilator. The RAM macros stay as instances
# of their models in dv/gls.
flat=$work/netlist_flat.v
echo "[gls] flattening the netlist with the cell functions (log $work/flatten.log)"
start=$(date +%s)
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
  exit 1
fi
yosys_script=$work/flatten.ys
{
  for file in "${liberty[@]}"; do
    echo "read_liberty -ignore_miss_func $file"
  done
  echo "read_verilog -lib dv/gls/fakeram_macros.v"
  echo "read_verilog $netlist"
  echo "hierarchy -check -top szb_top_reduced"
  echo "flatten"
  echo "opt_clean"
  echo "check -assert"
  echo "stat"
  echo "write_verilog -noattr $flat"
} > "$yosys_script"
rm -f "$flat"
yosys -q -l "$work/flatten.log" -s "$yosys_script" > /dev/null 2>&1 || {
  tail -20 "$work/flatten.log"
  echo "[gls] FAIL: flattening of the netlist"
  exit 1
}
echo "[gls] flattened in $(($(date +%s) - start)) s:" \
  "$(grep -o '^ *[0-9][0-9]* cells$' "$work/flatten.log" | tail -1 | tr -s ' ') in the flattened top"

# Run the whole case on the flattened netlist in Verilator, through the case
# runner, and check its lines and commits against the model
echo "[gls] running $name on the netlist in Verilator (log $work/netlist/run_case.log)"
mkdir -p "$work/netlist"
start=$(date +%s)
status=0
SZB_GLS_NETLIST=$flat BUILD_JOBS=$build_jobs python3 dv/tests/run_case.py \
  --build-root "$work/netlist" --timeout "$timeout_s" "$case_file" \
  > "$work/netlist/run_case.log" 2>&1 || status=$?
grep -v '^  %Warning\|^  \s' "$work/netlist/run_case.log" |
  grep 'run_case: \|cycles [0-9]*, lines\|check_lines: [0-9]* of\|check_lines: PASS\|check_commit: PASS\|FAIL' |
  tail -30 || true
echo "[gls] Verilator run took $(($(date +%s) - start)) s"
case_ok=0
if [ "$status" -eq 0 ] && grep -q "^run_case: PASS ($name)" "$work/netlist/run_case.log"; then
  case_ok=1
  echo "[gls] Verilator: $name passed on the netlist," \
    "$(grep -o 'cycles [0-9]*, lines published [0-9]*' "$work/netlist/run_case.log" | tail -1)," \
    "$(grep -o 'check_lines: [0-9]* of [0-9]* lines match the model' "$work/netlist/run_case.log" | tail -1)"
else
  echo "[gls] FAIL: $name on the netlist in Verilator"
fi

if [ "$replay_ok" -eq 1 ] && [ "$case_ok" -eq 1 ]; then
  echo "[gls] PASS: $name on the netlist"
  exit 0
fi
echo "[gls] FAIL: gate-level runs of $name"
exit 1

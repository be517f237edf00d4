#!/usr/bin/env bash
# Elaborate both builds in Yosys and reject latches, loops and bad drivers
set -euo pipefail
cd "$(dirname "$0")/.."
build=${BUILD:-build/elab}
mkdir -p "${build}"
export TMPDIR=/tmp

status=0
for top in szb_top_reduced szb_top; do
  log="${build}/${top}.log"
  echo "elab: yosys read_slang on ${top}"
  if ! yosys -q -l "${log}" -p "
      read_slang -D SYNTHESIS -f rtl/top/top.f --top ${top}
      hierarchy -check -top ${top}
      proc
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
      flatten
      check -assert
    " >/dev/null; then
    echo "elab: FAILED on ${top}, see ${log}"
    grep -iE "error|warning|latch|loop|driver" "${log}" | head -20 || true
    status=1
    continue
  fi
  if grep -qiE "found logic loop|multiple conflicting drivers|has no driver|Latch inferred" "${log}"; then
    echo "elab: ${top} log reports a loop, latch or driver problem"
    grep -iE "found logic loop|multiple conflicting drivers|has no driver|Latch inferred" "${log}" | head -20
    status=1
    continue
  fi
  echo "elab: ${top} clean"
done

if [ "${status}" -ne 0 ]; then
  echo "elab: FAIL"
  exit 1
fi
echo "elab: PASS"

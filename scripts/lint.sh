#!/usr/bin/env bash
# Lint both builds with Verilator and slang
set -euo pipefail
cd "$(dirname "$0")/.."

# Waivers for the whole design:
# SYNCASYNCNET: assertions use the asynchronous reset in disable iff, which
# Verilator counts as a synchronous use.
waivers=(-Wno-SYNCASYNCNET)

status=0
for top in szb_top szb_top_reduced; do
  echo "lint: verilator -Wall on ${top}"
  if ! verilator --lint-only -Wall "${waivers[@]}" -f rtl/top/top.f --top-module "${top}"; then
    echo "lint: verilator FAILED on ${top}"
    status=1
  fi
  echo "lint: slang on ${top}"
  if ! slang --quiet -f rtl/top/top.f --top "${top}"; then
    echo "lint: slang FAILED on ${top}"
    status=1
  fi
done

if [ "${status}" -ne 0 ]; then
  echo "lint: FAIL"
  exit 1
fi
echo "lint: PASS"

#!/usr/bin/env bash
# usage: run_case.sh NAME CASE TEST CHECK [plusargs...]
# CASE is a file name in dv/tests/cases without .json, a path to a case file, or "none";
# CHECK is yes or no.
# FRAMES overrides the frame count of the case, SEED the simulator seed. RAM_PLUSARG is added to
# the plusargs and RAM_SUFFIX to the name (see RAM_UNWRITTEN in the Makefile).
set -u

name=$1${RAM_SUFFIX:-}
case_name=$2
test=$3
check=$4
shift 4

: "${IW_ROOT:?}" "${PY:?}" "${TOP_SIM:?}" "${TOP_BUILD:?}"
seed=${SEED:-1}
out=$TOP_BUILD/$name
case_file=$IW_ROOT/dv/tests/cases/$case_name.json
case "$case_name" in
  */*) case_file=$case_name ;;
esac
case_start=$(date +%s.%N)
export PYTHONPATH=$IW_ROOT/dv/model

rm -rf "$out"
mkdir -p "$out"

frames=()
if [ -n "${FRAMES:-}" ]; then
  frames=(--frames "$FRAMES")
fi

if [ "$case_name" != none ]; then
  if ! "$PY" -m iwmodel.gen --case "$case_file" --out "$out" "${frames[@]}"; then
    echo "RESULT $name FAIL vector generation"
    exit 1
  fi
fi

start=$(date +%s.%N)
ram=()
if [ -n "${RAM_PLUSARG:-}" ]; then
  ram=("$RAM_PLUSARG")
fi
"$TOP_SIM" +test="$test" +dir="$out" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@" "${ram[@]}" \
  >"$out/sim.log" 2>&1
sim_rc=$?
stop=$(date +%s.%N)
cat "$out/sim.log"

clocks=$(sed -n 's/^MEASURED sim_clocks //p' "$out/sim.log")
if [ -n "$clocks" ]; then
  awk -v c="$clocks" -v a="$start" -v b="$stop" \
    'BEGIN { printf "MEASURED sim_clocks_per_second %.0f (%.1f s)\n", c / (b - a), b - a }'
else
  awk -v a="$start" -v b="$stop" 'BEGIN { printf "simulation stopped after %.1f s\n", b - a }'
fi
if [ $sim_rc -eq 0 ] && ! grep -q "^RESULT tb .* PASS" "$out/sim.log"; then
  sim_rc=1
fi
if [ ${#ram[@]} -gt 0 ] && ! grep -q "^MEASURED ram-unwritten" "$out/sim.log"; then
  echo "no ram-unwritten line in $out/sim.log"
  sim_rc=1
fi

check_rc=0
if [ "$check" = yes ]; then
  "$PY" -m iwmodel.check --case "$case_file" --dir "$out"
  check_rc=$?
fi

awk -v n="$name" -v a="$case_start" -v b="$(date +%s.%N)" \
  'BEGIN { printf "MEASURED case_seconds %s %.1f\n", n, b - a }'

if [ $sim_rc -ne 0 ] || [ $check_rc -ne 0 ]; then
  echo "RESULT $name FAIL (simulation rc $sim_rc, checker rc $check_rc)"
  exit 1
fi
echo "RESULT $name PASS"

#!/usr/bin/env bash
# runs the top cases on the coverage build, merges and reports
set -u

: "${IW_ROOT:?}" "${PY:?}" "${COV_BUILD:?}" "${COV_SIM:?}" "${COV_SNAPSHOT:?}"
runs=$COV_BUILD/runs
rm -rf "$runs" "$COV_BUILD/annotated" "$COV_BUILD"/*.dat
mkdir -p "$runs"

# name, frames, case, test, check, plusargs
cases=(
  "four-aligned|4|top_four_carriers_aligned|stream|yes|"
  "retune||top_retune|stream|yes|"
  "overflow||top_overflow|stream|yes|"
  "restart|8|top_four_carriers_aligned|restart|no|+stall=none"
  "reset|5|top_one_carrier|reset|no|"
  "offsets||top_offsets|stream|yes|"
  "offsets-fractional||top_offsets_fractional|stream|yes|"
  "regs||none|regs|no|"
)

start=$(date +%s)
pids=()
names=()
for entry in "${cases[@]}"; do
  IFS='|' read -r name frames case_name test check extra <<<"$entry"
  args=("$name" "$case_name" "$test" "$check")
  [ -n "$extra" ] && args+=("$extra")
  FRAMES=$frames TOP_BUILD=$runs TOP_SIM=$COV_SIM \
    "$IW_ROOT/dv/top/run_case.sh" "${args[@]}" \
    "+verilator+coverage+file+$runs/$name.dat" >"$runs/$name.log" 2>&1 &
  pids+=($!)
  names+=("$name")
done

failed=0
for index in "${!pids[@]}"; do
  name=${names[$index]}
  if ! wait "${pids[$index]}"; then
    failed=1
  fi
  grep -h "^RESULT $name " "$runs/$name.log" || { echo "RESULT $name FAIL no verdict"; failed=1; }
  if [ ! -s "$runs/$name.dat" ]; then
    echo "RESULT $name FAIL no coverage file"
    failed=1
  fi
done
echo "MEASURED coverage_run_seconds $(($(date +%s) - start))"

dats=("$runs"/*.dat)
if [ ! -s "${dats[0]}" ]; then
  echo "RESULT coverage FAIL no coverage files"
  exit 1
fi
verilator_coverage --write "$COV_BUILD/merged.dat" "${dats[@]}" || {
  echo "RESULT coverage FAIL merge"
  exit 1
}
"$PY" "$IW_ROOT/dv/coverage/coverage.py" --dat "$COV_BUILD/merged.dat" --root "$COV_SNAPSHOT" \
  --exclusions "$IW_ROOT/dv/coverage/exclusions.txt" --report "$COV_BUILD/uncovered.txt" \
  --filtered "$COV_BUILD/rtl.dat"
report_rc=$?

# annotated rtl sources, exclusions left out
verilator_coverage --annotate "$COV_BUILD/annotated" --annotate-min 1 "$COV_BUILD/rtl.dat" \
  >"$COV_BUILD/annotate.log" 2>&1 || {
  echo "RESULT coverage FAIL annotate"
  exit 1
}
sed -n 's/^  \(line\|branch\|user\) *: \(.*\)$/MEASURED coverage_per_instance \1 \2/p' "$COV_BUILD/annotate.log"
echo "annotated sources in $COV_BUILD/annotated"

if [ $failed -ne 0 ]; then
  echo "RESULT coverage-runs FAIL a top case failed, see $runs"
  exit 1
fi
exit $report_rc

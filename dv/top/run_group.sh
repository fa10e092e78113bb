#!/usr/bin/env bash
# usage: run_group.sh NAME MODULE [arguments...]
# python -m iwmodel.MODULE --out DIR ARGUMENTS writes case files and prints their paths; each runs
# as its own stream case, and the group fails when one of them fails.
set -u -o pipefail

name=$1
module=$2
shift 2

: "${IW_ROOT:?}" "${PY:?}" "${TOP_BUILD:?}"
export PYTHONPATH=$IW_ROOT/dv/model
cases_dir=$TOP_BUILD/$name-cases
rm -rf "$cases_dir"
mkdir -p "$cases_dir"

if ! paths=$("$PY" -m "iwmodel.$module" --out "$cases_dir" "$@"); then
  echo "RESULT $name FAIL case generation"
  exit 1
fi
if [ -z "$paths" ]; then
  echo "RESULT $name FAIL no case generated"
  exit 1
fi

failed=()
summary=()
for path in $paths; do
  case_name=$(basename "$path" .json)
  log=$cases_dir/$case_name.log
  verdict=PASS
  if ! "$IW_ROOT/dv/top/run_case.sh" "$name-$case_name" "$path" stream yes 2>&1 | tee "$log"; then
    failed+=("$case_name")
    verdict=FAIL
  fi
  figures=$(awk '/^MEASURED evm_db_worst_carrier/ { evm = $3 }
    /^MEASURED worst_symbol_evm_db -?[0-9]/ { sym = $3 " (carrier " $5 ", frame " $7 ", index " $10 ")" }
    /^MEASURED lost_symbols_total/ { lost = $3 }
    /^MEASURED case_seconds/ { sec = $4 }
    END { printf "worst carrier EVM %s dB, worst symbol %s dB, lost %s, %s s", evm, sym, lost, sec }' "$log")
  summary+=("MEASURED $name $case_name: $figures, $verdict")
  while read -r line; do
    summary+=("MEASURED $name $case_name ${line#MEASURED }")
  done < <(grep -E '^MEASURED (evm_references_db|evm_vs_float_db|noiseless_rule|symbols_above_limit|fade_rule|fade_freq_loop_move)' "$log")
done
printf '%s\n' "${summary[@]}"

if [ ${#failed[@]} -ne 0 ]; then
  echo "RESULT $name FAIL ${failed[*]}"
  exit 1
fi
echo "RESULT $name PASS"

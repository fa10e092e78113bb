#!/usr/bin/env bash
# usage: run_group.sh NAME MODULE [arguments...]
# python -m iwmodel.MODULE --out DIR ARGUMENTS writes case files and prints their paths; each runs
# as its own stream case, and the group fails when one of them fails.
set -u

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
for path in $paths; do
  case_name=$(basename "$path" .json)
  if ! "$IW_ROOT/dv/top/run_case.sh" "$name-$case_name" "$path" stream yes; then
    failed+=("$case_name")
  fi
done

if [ ${#failed[@]} -ne 0 ]; then
  echo "RESULT $name FAIL ${failed[*]}"
  exit 1
fi
echo "RESULT $name PASS"

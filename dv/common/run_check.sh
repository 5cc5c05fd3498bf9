#!/usr/bin/env bash
# Run one check command and record its result
#
# Usage: run_check.sh NAME DIR TIMEOUT_S [--flatten "LISTS" FLAT.f] COMMAND [ARGS...]
#
# The command runs from the repository root with its output in DIR/check.log,
# after the file lists, if given, are flattened into FLAT.f. Exit 0 passes.
# DIR/result gets one line in the form the test runner writes.
set -uo pipefail

name=$1 dir=$2 limit=$3
shift 3
here=$(cd "$(dirname "$0")/../.." && pwd)

mkdir -p "$dir"
rm -f "$dir/result"
log=${dir#"$here"/}/check.log

# Write the result: status, name, seed, kind of failure, detail
finish() {
  printf '%s\t%s\t-\t%s\t%s\n' "$1" "$name" "$2" "$3" >"$dir/result"
  printf '%-5s %s%s\n' "$1" "$name" "${3:+  $3}"
  exit 0
}

# Flatten the file lists
if [[ ${1:-} == --flatten ]]; then
  # shellcheck disable=SC2086
  if ! "$here/dv/common/flatten_filelist.sh" $2 >"$3" 2>"$dir/check.log"; then
    finish FAIL build "file lists: $(head -1 "$dir/check.log")"
  fi
  shift 3
fi

if ! command -v "$1" >/dev/null; then
  finish FAIL build "tool $1 not found"
fi

# Run the check
printf '%s\n' "$*" >"$dir/command"
timeout --kill-after=10 "$limit" "$@" >"$dir/check.log" 2>&1
rc=$?
if ((rc == 124 || rc == 137)); then
  finish FAIL timeout "time-out after $limit s ($log)"
elif ((rc != 0)); then
  finish FAIL fail "exit $rc ($log)"
fi
finish PASS pass ""

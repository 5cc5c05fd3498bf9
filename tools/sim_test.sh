#!/usr/bin/env bash
# Run one simulation test
#
# Usage: sim_test.sh NAME SEED DIR TOP "LISTS" "C_SOURCES" "PLUSARGS" [TIMEOUT_S]
#
# PLUSARGS holds +plusargs for the testbench and these portable options:
#   @random-init=MODULE  registers of MODULE start from random two-state
#                        values drawn from the seed, instead of X
#   @no-cell-timing      the cell models' timing paths and checks are off,
#                        for a netlist run without delays
#
# Compiles and runs the test in DIR with Poppy and writes DIR/result. It always
# exits 0 when it could write the result, so that make carries on with the other
# tests; the summary decides the run.
set -uo pipefail

name=$1 seed=$2 dir=$3 top=$4 lists=$5 csrcs=$6 plusargs=$7 limit=${8:-900}
here=$(cd "$(dirname "$0")/.." && pwd)
sim=${SIM:-poppy}
label="$name seed=$seed"

mkdir -p "$dir"
rm -f "$dir/result" "$dir/status"

# Write the result: status, name, seed, kind of failure, detail
finish() {
  local status=$1 kind=$2 detail=$3
  printf '%s\t%s\t%s\t%s\t%s\n' "$status" "$name" "$seed" "$kind" "$detail" >"$dir/result"
  printf '%-5s %s  %s\n' "$status" "$label" "$detail"
  exit 0
}

# Flatten the file lists into the test folder
# shellcheck disable=SC2086
if ! "$here/dv/common/flatten_filelist.sh" $lists >"$dir/files.f" 2>"$dir/flatten.log"; then
  finish FAIL build "file lists: $(head -1 "$dir/flatten.log")"
fi

# Check the C sources exist
c_abs=()
for c in $csrcs; do
  [[ -f $c ]] || finish FAIL build "missing C source $c"
  c_abs+=("$(realpath "$c")")
done

command -v "$sim" >/dev/null || finish FAIL build "simulator $sim not found"

# Translate the portable options
run_args=()
for word in $plusargs; do
  case $word in
    +*) run_args+=("$word") ;;
    @random-init=?*) run_args+=("--two-state=random:$seed" "--two-state-module" "${word#@random-init=}") ;;
    @no-cell-timing) run_args+=("-nospecify") ;;
    *) finish FAIL build "unknown test option $word" ;;
  esac
done

# Run the simulator
start=$(date +%s%N)
(cd "$dir" && timeout --kill-after=10 "$limit" \
  "$sim" sim -f files.f "${c_abs[@]+"${c_abs[@]}"}" --top "$top" --seed "$seed" \
  --status status --status-ended "${run_args[@]+"${run_args[@]}"}") >"$dir/sim.log" 2>&1
rc=$?
tenths=$((($(date +%s%N) - start) / 100000000))
secs="$((tenths / 10)).$((tenths % 10))"

first=$(sed -n 1p "$dir/status" 2>/dev/null)
ended=$(sed -n 2p "$dir/status" 2>/dev/null)
log=${dir#"$here"/}/sim.log

if ((rc == 124 || rc == 137)); then
  finish FAIL timeout "time-out after ${limit} s ($log)"
fi
case $first in
  refused* | "")
    if grep -q "could not be built" "$dir/sim.log"; then
      finish FAIL build "build error in C sources ($log)"
    fi
    [[ -z $first ]] && finish FAIL crash "simulator crashed, exit $rc ($log)"
    finish FAIL build "build error ($log)"
    ;;
esac
errors=${first#* }
case $ended in
  finish*)
    if ((rc == 0)) && [[ $errors == 0 ]]; then
      finish PASS pass "${secs} s"
    fi
    finish FAIL fail "errors in simulation: $errors ($log)"
    ;;
  fatal*)
    finish FAIL fail "\$fatal, errors in simulation: $errors ($log)"
    ;;
  timeout*)
    finish FAIL timeout "simulation time limit reached ($log)"
    ;;
  idle*)
    finish FAIL fail "ended without \$finish ($log)"
    ;;
  stop*)
    finish FAIL fail "\$stop reached ($log)"
    ;;
  *)
    finish FAIL crash "simulator ended with '$ended', exit $rc ($log)"
    ;;
esac

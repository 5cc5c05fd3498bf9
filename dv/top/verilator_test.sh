#!/usr/bin/env bash
# Top-level test under Verilator
#
# Usage: verilator_test.sh NAME SEED DIR MODEL_DIR "PLUSARGS" [TIMEOUT_S]
set -uo pipefail

name=$1 seed=$2 dir=$3 model=$4 plusargs=$5 limit=${6:-900}
here=$(cd "$(dirname "$0")/../.." && pwd)
label="$name seed=$seed"

mkdir -p "$dir"
rm -f "$dir/result"
log=${dir#"$here"/}/sim.log

# Write the result line and stop
finish() {
  printf '%s\t%s\t%s\t%s\t%s\n' "$1" "$name" "$seed" "$2" "$3" >"$dir/result"
  printf '%-5s %s  %s\n' "$1" "$label" "$3"
  exit 0
}

# Check the model was built
if [[ ! -x $model/obj/Vtb ]]; then
  finish FAIL build "Verilator build failed (${model#"$here"/}/check.log)"
fi

# Translate the test options
# Verilator cannot start one module from random values, so @random-init
# randomizes every variable without an initial value, testbench included.
run_args=("+verilator+seed+$seed" "+verilator+error+limit+100000")
for word in $plusargs; do
  case $word in
    +*) run_args+=("$word") ;;
    @random-init=?*) run_args+=("+verilator+rand+reset+2") ;;
    *) finish FAIL build "unknown test option $word" ;;
  esac
done

# Run the model
printf '%s\n' "$model/obj/Vtb ${run_args[*]}" >"$dir/command"
start=$(date +%s%N)
(cd "$dir" && timeout --kill-after=10 "$limit" "$model/obj/Vtb" "${run_args[@]}") >"$dir/sim.log" 2>&1
rc=$?
tenths=$((($(date +%s%N) - start) / 100000000))
secs="$((tenths / 10)).$((tenths % 10))"

# Judge the run: $error and failed assertions print %Error, $fatal prints %Fatal
errors=$(grep -c '%Error' "$dir/sim.log")
fatal=$(grep -c '%Fatal' "$dir/sim.log")
ended=$(grep -c '^- .*: Verilog \$finish$' "$dir/sim.log")

if ((rc == 124 || rc == 137)); then
  finish FAIL timeout "time-out after ${limit} s ($log)"
fi
if ((fatal > 0)); then
  finish FAIL fail "\$fatal, errors in simulation: $errors ($log)"
fi
if ((ended == 0)); then
  ((rc != 0)) && finish FAIL crash "model ended with exit $rc ($log)"
  finish FAIL fail "ended without \$finish ($log)"
fi
if ((errors > 0)); then
  finish FAIL fail "errors in simulation: $errors ($log)"
fi
((rc != 0)) && finish FAIL crash "model ended with exit $rc after \$finish ($log)"
finish PASS pass "${secs} s"

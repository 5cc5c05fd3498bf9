#!/usr/bin/env bash
# Synthesize one top
#
# Usage: synth_run.sh TOP DIR TARGET TIMEOUT_S LISTS...
#
# TOP names the run. SYN_MODULE gives the module when it differs, and
# SYN_PARAMETERS its parameter settings (NAME=VALUE, separated by spaces).
# Runs gatesyn with tools/synth.tcl in DIR and writes DIR/run.txt with the
# outcome. It exits 0 whenever run.txt was written, so that make carries on
# with the other tops; tools/synth_table.py judges the run.
set -uo pipefail

top=$1 dir=$2 target=$3 limit=$4
module=${SYN_MODULE:-$top}
parameters=${SYN_PARAMETERS:-}
shift 4
lists=("$@")
here=$(cd "$(dirname "$0")/.." && pwd)
started=$(date -u +%Y-%m-%dT%H:%M:%SZ)
start_ns=$(date +%s%N)

mkdir -p "$dir"
dir=$(cd "$dir" && pwd)
rm -rf "$dir"/run.txt "$dir"/*.txt "$dir"/netlist.v "$dir"/synth.log "$dir"/stages "$dir"/reference.v*

# Write the outcome: status, exit code and reason
finish() {
  local status=$1 code=$2 reason=$3
  local seconds=$((($(date +%s%N) - start_ns) / 1000000000))
  {
    printf 'top\t%s\n' "$top"
    printf 'target\t%s\n' "$target"
    printf 'module\t%s\n' "$module"
    printf 'parameters\t%s\n' "${parameters:--}"
    printf 'started\t%s\n' "$started"
    printf 'seconds\t%s\n' "$seconds"
    printf 'status\t%s\n' "$status"
    printf 'exit\t%s\n' "$code"
    printf 'reason\t%s\n' "$reason"
    printf 'memory_limit\t%s\n' "$SYN_MEMORY_MAX_BITS"
    printf 'effort\t%s\n' "$SYN_EFFORT"
    printf 'tool\t%s\n' "$(gatesyn --version 2>/dev/null | head -1)"
  } >"$dir/run.txt"
  printf 'synth %s: %s after %s s%s\n' "$top" "$status" "$seconds" "${reason:+ ($reason)}"
  exit 0
}

# Check the inputs
((${#lists[@]} > 0)) || finish failed - "no file list given"
command -v gatesyn >/dev/null || finish failed - "gatesyn not found"
[[ -n ${FLOW_HOME:-} ]] || finish failed - "FLOW_HOME is not set"
for file in $SYN_CELL_LIBS $SYN_MACRO_LIBS $SYN_LEFS $SYN_WIRE_RC $SYN_SDC; do
  [[ -f $file ]] || finish failed - "missing $file"
done

# Flatten the file lists
if ! (cd "$here" && dv/common/flatten_filelist.sh "${lists[@]}") >"$dir/files.f" 2>"$dir/flatten.log"; then
  finish failed - "file lists: $(head -1 "$dir/flatten.log")"
fi
printf 'synth %s: %s files from %s\n' "$top" "$(grep -cv '^[+-]' "$dir/files.f")" "${lists[*]}"

# Run synthesis
export SYN_TOP=$module SYN_PARAMETERS=$parameters SYN_OUT=$dir SYN_FILES=$dir/files.f
export SYN_SDC=$here/$SYN_SDC SYN_THREADS=${SYN_THREADS:-2}
(cd "$dir" && timeout --kill-after=10 "$limit" gatesyn "$here/tools/synth.tcl") >"$dir/synth.log" 2>&1
rc=$?

if ((rc == 124 || rc == 137)); then
  finish failed "$rc" "time-out after $limit s"
elif ((rc != 0)); then
  first=$(grep -m1 '^ERROR' "$dir/synth.log" | sed "s|$here/||g" | cut -c1-300)
  finish failed "$rc" "${first:-gatesyn exit $rc, no error line in synth.log}"
fi
finish done 0 ""

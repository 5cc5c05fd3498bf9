#!/usr/bin/env bash
# Mutant equivalence proof
#
# Usage: mutant_equiv.sh TOP LIST ORIGINAL MUTATED DIR TIMEOUT_S
set -uo pipefail

source "$(dirname "$0")/equiv_job.sh"

top=$1 list=$2 original=$3 mutated=$4 dir=$5 limit=$6
here=$(cd "$(dirname "$0")/.." && pwd)

# Jobs whose mutated copy is synthesized with every register kept
keep_jobs=${MUTANT_EQUIV_KEEP_REGISTERS-lvf_uop_cache}

mkdir -p "$dir"
dir=$(cd "$dir" && realpath .)
rm -rf "$dir/verdict" "$dir/in" "$dir"/eqcheck.work.*
mkdir -p "$dir/in"

# Write the verdict: outcome and detail
verdict() {
  printf '%s\t%s\n' "$1" "$2" >"$dir/verdict"
  echo "equivalence $top: $1${2:+ ($2)}"
  exit 0
}

# Check the tools and the libraries
for tool in gatesyn eqcheck; do
  command -v "$tool" >/dev/null || verdict error "$tool not found"
done
[[ -n ${SYN_CELL_LIBS:-} && -n ${SYN_MACRO_LIBS:-} ]] ||
  verdict error "SYN_CELL_LIBS and SYN_MACRO_LIBS are not set; run through make"
libs=($SYN_CELL_LIBS $SYN_MACRO_LIBS)
for file in "${libs[@]}"; do
  [[ -f $file ]] || verdict error "missing library $file"
done
lib_flags=()
for file in "${libs[@]}"; do
  lib_flags+=(--lib "$file")
done

# Flatten the sources of both trees
for side in original mutated; do
  root=${!side}
  (cd "$root" && "$here/dv/common/flatten_filelist.sh" "$list") >"$dir/$side.f" 2>"$dir/flatten.log" ||
    verdict error "file list $list: $(head -1 "$dir/flatten.log")"
done

# Write the reference from the original sources
echo "equivalence $top: reference from the original sources"
(cd "$dir" && gatesyn ref --top "$top" "${lib_flags[@]}" --ignore-assertions \
  --findings "$dir/findings.txt" -o "$dir/in/ref.v" -f "$dir/original.f") >"$dir/ref.log" 2>&1 ||
  verdict error "reference failed: $(grep -m1 '^ERROR' "$dir/ref.log" | cut -c1-200)"

# Synthesize the mutated copy, keeping the stages for the checker
# Registers keep their polarity, or the checker cannot pair them.
if [[ " $keep_jobs " == *" $top "* ]]; then
  echo "equivalence $top: synthesizing the mutated copy, registers kept"

  # Keep every register of the source, as the registers that synthesis merges
  # leave the checker with no relation between the registers in these jobs.
  (cd "$dir" && SYN_RESET=${SYN_RESET:-rst_n} SYN_THREADS=${SYN_THREADS:-2} \
    timeout --kill-after=10 "$limit" gatesyn "$here/tools/mutant_synth.tcl" \
    "$top" "$dir/mutated.f" "$dir/in/net.v" "$dir/in/stages") >"$dir/synth.log" 2>&1
else
  echo "equivalence $top: synthesizing the mutated copy"
  (cd "$dir" && timeout --kill-after=10 "$limit" gatesyn --top "$top" "${lib_flags[@]}" \
    --same-polarity --reset "${SYN_RESET:-rst_n}" --threads "${SYN_THREADS:-2}" --ignore-assertions \
    --stages "$dir/in/stages" -o "$dir/in/net.v" -f "$dir/mutated.f") >"$dir/synth.log" 2>&1
fi
rc=$?
((rc == 124 || rc == 137)) && verdict undecided "synthesis time-out after $limit s"
((rc == 0)) || verdict error "synthesis of the mutated copy failed: $(grep -m1 '^ERROR' "$dir/synth.log" | cut -c1-200)"

# Write the job
# The checker refuses inputs in its working folder, so they lie in in/.
write_equiv_job "$dir/job.yaml" "$top" in/ref.v in/net.v "$limit" "${libs[@]}"

# Prove it
echo "equivalence $top: proving the mutated netlist against the original"
(cd "$dir" && timeout --kill-after=30 "$((limit + 120))" eqcheck --config job.yaml) >"$dir/eqcheck.out" 2>&1
rc=$?
summary=$(grep -v 'search is at work' "$dir/eqcheck.out" | tail -1 | sed 's/^\(\[[^]]*\] \)*//' | cut -c1-200)
case $rc in
  0) verdict equivalent "$summary" ;;
  1) verdict different "$summary" ;;
  2) verdict undecided "no answer: $summary" ;;
  124 | 137) verdict undecided "time-out after $((limit + 120)) s" ;;
  *) verdict error "checker exit $rc: $summary" ;;
esac

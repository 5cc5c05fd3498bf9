#!/usr/bin/env bash
# Run one mutant row
#
# Usage: run_mutant.sh ID DIR [TABLE]
set -uo pipefail

id=$1 dir=$2
here=$(cd "$(dirname "$0")/../.." && pwd)
table=${3:-$here/dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-$here/dv/mutants/waivers.tsv}
equiv=${MUTANT_EQUIV:-$here/tools/mutant_equiv.sh}
equiv_timeout=${MUTANT_EQUIV_TIMEOUT:-1800}
prover=${MUTANT_PROVER:-$here/dv/mutants/sby_proof.sh}
proof_timeout=${MUTANT_PROOF_TIMEOUT:-900}
name="mutant-$id"
waivers_allowed=2

mkdir -p "$dir"
dir=$(cd "$dir" && pwd)
rm -f "$dir/result"

# Write the result: status, name, seed, kind, detail
finish() {
  printf '%s\t%s\t-\t%s\t%s\n' "$1" "$name" "$2" "$3" >"$dir/result"
  printf '%-5s %s%s\n' "$1" "$name" "${3:+  $3}"
  exit 0
}

# Write the result of a proof from its verdict file: outcome, a tab, detail
finish_proof() {
  local verdict outcome detail
  verdict=$(head -1 "$1" 2>/dev/null)
  IFS=$'\t' read -r outcome detail <<<"$verdict"
  case ${outcome:-} in
    equivalent) finish PASS equivalent "proved equivalent ($job): $detail" ;;
    different) finish FAIL survived "not equivalent ($job): $detail" ;;
    undecided) finish FAIL timeout "no proof ($job): $detail" ;;
    "") finish FAIL missing "$2 wrote no verdict (${dir#"$here"/}/run.log)" ;;
    *) finish FAIL build "$2 could not run: $detail" ;;
  esac
}

# Read the row
row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
[[ -n $row ]] || finish FAIL missing "no row $id in $table"
IFS=$'\t' read -r _ unit file line old new kind test <<<"$row"
echo "mutant $id ($unit, $kind): $file:$line, checked by $test"

# Count the waived rows of the whole table
waived_rows=$(awk -F'\t' 'NR > 1 && $8 == "waived" { n++ } END { print n + 0 }' "$table")
if ((waived_rows > waivers_allowed)); then
  finish FAIL waivers "$waived_rows rows are waived, at most $waivers_allowed may be"
fi

# Look up the reason and the original test of a waived row
reason=""
if [[ $test == waived ]]; then
  [[ -f $waivers ]] || finish FAIL waivers "row $id is waived, but there is no ${waivers#"$here"/}"
  waiver=$(awk -F'\t' -v id="$id" '$1 == id' "$waivers")
  IFS=$'\t' read -r _ test reason <<<"$waiver"
  [[ -n ${reason:-} ]] || finish FAIL waivers "row $id is waived with no reason in ${waivers#"$here"/}"
  [[ -n ${test:-} ]] || test=-
fi

# Copy the tree and check that the line is still there
rm -rf "$dir/tree" "$dir/build" "$dir/equiv" "$dir/sby"
mkdir -p "$dir/tree"
for part in Makefile tools syn rtl dv include; do
  [[ -e $here/$part ]] && cp -r "$here/$part" "$dir/tree/"
done
current=$(sed -n "${line}p" "$dir/tree/$file" 2>/dev/null)
if [[ $current != "$old" ]]; then
  # Follow a line that edits above it have moved, when its text is still
  # there exactly once
  matches=$(OLD_TEXT=$old awk '$0 == ENVIRON["OLD_TEXT"] { print NR }' "$dir/tree/$file" 2>/dev/null)
  if [[ -n $matches && $(wc -l <<<"$matches") -eq 1 ]]; then
    echo "mutant $id: $file:$line moved to line $matches"
    line=$matches
  else
    finish FAIL stale "line $file:$line is gone or changed; the row leaves the table"
  fi
fi

# Apply the fault
OLD_TEXT=$old NEW_TEXT=$new awk -v target="$line" \
  'NR == target { print ENVIRON["NEW_TEXT"]; next } { print }' \
  "$dir/tree/$file" >"$dir/mutated" && mv "$dir/mutated" "$dir/tree/$file"
diff <(printf '%s\n' "$old") <(sed -n "${line}p" "$dir/tree/$file") >"$dir/diff"
echo "mutant $id ($unit, $kind): $file:$line" >"$dir/run.log"

# Prove an equivalence job: the mutated copy against the original sources
if [[ $test == equiv:* ]]; then
  job=${test#equiv:}
  list=dv/mutants/equiv/$job.f
  [[ -f $here/$list ]] || finish FAIL missing "no file list $list for equivalence job $job"
  [[ -x $equiv ]] || finish FAIL missing "no equivalence script ${equiv#"$here"/}"
  echo "mutant $id: proving $job equivalent to the original"
  "$equiv" "$job" "$list" "$here" "$dir/tree" "$dir/equiv" "$equiv_timeout" >>"$dir/run.log" 2>&1
  finish_proof "$dir/equiv/verdict" "equivalence job $job"
fi

# Prove a job with the open formal tools: the mutated copy against the original sources
if [[ $test == sby:* ]]; then
  job=${test#sby:}
  conf=dv/mutants/sby/$job.conf
  [[ -f $here/$conf ]] || finish FAIL missing "no job file $conf for proof $job"
  [[ -x $prover ]] || finish FAIL missing "no proof script ${prover#"$here"/}"
  echo "mutant $id: proving $job equivalent to the original with the open formal tools"
  timeout --kill-after=30 "$((proof_timeout + 120))" \
    "$prover" "$here/$conf" "$here" "$dir/tree" "$dir/sby" "$proof_timeout" >>"$dir/run.log" 2>&1
  rc=$?
  ((rc == 124 || rc == 137)) && finish FAIL timeout "no proof ($job): time-out after $((proof_timeout + 120)) s"
  finish_proof "$dir/sby/verdict" "proof $job"
fi

# A waived row with no test left to run
if [[ -n $reason && $test == - ]]; then
  finish PASS waived "waived ($reason)"
fi

# Run the row's test in the copy
echo "mutant $id: running $test"
${MAKE:-make} --no-print-directory -C "$dir/tree" BUILD="$dir/build" "test-$test" >>"$dir/run.log" 2>&1
results=("$dir"/build/tests/"$test"/seed*/result)
[[ -f ${results[0]} ]] || finish FAIL missing "test $test did not run (${dir#"$here"/}/run.log)"

# Decide: a failing check in the testbench kills, a build error or time-out does not
killed="" built=yes timed_out=""
for result in "${results[@]}"; do
  IFS=$'\t' read -r status _ seed failure detail <"$result"
  case $failure in
    fail)
      # A test program that did not build fails every seed in the model's
      # loader. That is a build error of the run, never a kill.
      if grep -q 'reference model could not load the program' "${result%/result}/sim.log" 2>/dev/null; then
        finish FAIL missing "the test program did not build (${dir#"$here"/}/build/top/cases)"
      fi
      # Quote the first error of the killing seed
      if [[ -z $killed ]]; then
        first=$(grep -m1 'ERROR' "${result%/result}/sim.log" 2>/dev/null | sed -e "s|$dir/tree/||g" -e 's|^ERROR: ||' | cut -c1-200)
        killed="seed $seed: ${first:-$detail}"
      fi
      ;;
    build) built="" ;;
    timeout | crash) timed_out="seed $seed: $detail" ;;
  esac
done
if [[ -z $built ]]; then
  finish FAIL build "does not build; the row leaves the table"
elif [[ -n $killed ]]; then
  finish PASS killed "killed by $test ($killed)"
elif [[ -n $timed_out ]]; then
  finish FAIL timeout "no kill, simulator stopped ($timed_out)"
elif [[ -n $reason ]]; then
  finish PASS waived "waived ($reason), survived $test"
fi
finish FAIL survived "survived $test"

#!/usr/bin/env bash
# Apply one mutant row to a copy of the tree and run its test
#
# Usage: run_mutant.sh ID DIR [TABLE]
#
# Copies the sources into DIR/tree, replaces the row's line there (never in
# place), runs the row's test with its results in DIR/build, and writes
# DIR/result. Killed passes. A build error, a simulator time-out or crash, a
# test that cannot be found and a line that is gone are no kill and fail.
set -uo pipefail

id=$1 dir=$2
here=$(cd "$(dirname "$0")/../.." && pwd)
table=${3:-$here/dv/mutants/mutants.tsv}
name="mutant-$id"

mkdir -p "$dir"
dir=$(cd "$dir" && pwd)
rm -f "$dir/result"

# Write the result: status, name, seed, kind of failure, detail
finish() {
  printf '%s\t%s\t-\t%s\t%s\n' "$1" "$name" "$2" "$3" >"$dir/result"
  printf '%-5s %s%s\n' "$1" "$name" "${3:+  $3}"
  exit 0
}

# Read the row
row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
[[ -n $row ]] || finish FAIL missing "no row $id in $table"
IFS=$'\t' read -r _ unit file line old new kind test <<<"$row"

# Copy the tree and check that the line is still there
rm -rf "$dir/tree" "$dir/build"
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

# Run the row's test in the copy
echo "mutant $id ($unit, $kind): $file:$line" >"$dir/run.log"
${MAKE:-make} --no-print-directory -C "$dir/tree" BUILD="$dir/build" "test-$test" >>"$dir/run.log" 2>&1
results=("$dir"/build/tests/"$test"/seed*/result)
[[ -f ${results[0]} ]] || finish FAIL missing "test $test did not run (${dir#"$here"/}/run.log)"

# Decide: a failing check in the testbench kills, a build error or time-out does not
killed="" built=yes timed_out=""
for result in "${results[@]}"; do
  IFS=$'\t' read -r status _ seed failure detail <"$result"
  case $failure in
    fail) killed=${killed:-"seed $seed: $detail"} ;;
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
fi
finish FAIL survived "survived $test"

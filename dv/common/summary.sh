#!/usr/bin/env bash
# Summarize test and check results
#
# Usage: summary.sh TITLE KNOWN_ISSUES RESULT_FILE...
#
# Prints one line a result, marks failures listed in KNOWN_ISSUES as KNOWN,
# reports listed entries that passed, and ends with "N passed, N failed".
# Exits 1 if a result is missing or a failure is not a known issue.
set -uo pipefail

title=$1 known_file=$2
shift 2

declare -A known=()
if [[ -f $known_file ]]; then
  while IFS= read -r line || [[ -n $line ]]; do
    line=${line%%#*}
    read -r key reason <<<"$line" || true
    [[ -n ${key:-} ]] && known[$key]=${reason:-no reason given}
  done <"$known_file"
fi

passed=0 failed=0 unexpected=0 known_failed=0
declare -a fixed=()
declare -A still_failing=()

echo "---- $title"
for file in "$@"; do
  if [[ ! -s $file ]]; then
    printf '%-5s %s  %s\n' FAIL "${file%/result}" "no result written"
    failed=$((failed + 1))
    unexpected=$((unexpected + 1))
    continue
  fi
  IFS=$'\t' read -r status name seed kind detail <"$file"
  label=$name
  [[ $seed != - ]] && label="$name seed=$seed"
  key=""
  if [[ -n ${known["$name:$seed"]+x} ]]; then
    key="$name:$seed"
  elif [[ -n ${known[$name]+x} ]]; then
    key=$name
  fi
  if [[ $status == PASS ]]; then
    passed=$((passed + 1))
    printf '%-5s %s\n' PASS "$label"
    [[ -n $key ]] && fixed+=("$key")
  elif [[ -n $key ]]; then
    failed=$((failed + 1))
    known_failed=$((known_failed + 1))
    still_failing[$key]=1
    printf '%-5s %s  %s [known issue: %s]\n' KNOWN "$label" "$detail" "${known[$key]}"
  else
    failed=$((failed + 1))
    unexpected=$((unexpected + 1))
    printf '%-5s %s  %s\n' FAIL "$label" "$detail"
  fi
done

# Report listed issues that no longer fail
for key in $(printf '%s\n' "${fixed[@]+"${fixed[@]}"}" | sort -u); do
  [[ -n ${still_failing[$key]+x} ]] && continue
  echo "note: $key passed but is listed in $known_file; take it off the list"
done
((known_failed > 0)) && echo "note: known issues among the failures: $known_failed"
((unexpected > 0)) && echo "note: failures that are not known issues: $unexpected"
echo "$passed passed, $failed failed"
((unexpected == 0))

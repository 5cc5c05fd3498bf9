#!/usr/bin/env bash
# Count mutant results
#
# Usage: count_results.sh TITLE RESULT_FILE...
#
# Prints one line with the number of rows and how each was decided. A missing
# result or a failed row counts as not decided.
set -uo pipefail

title=$1
shift

rows=0 killed=0 equivalent=0 waived=0 undecided=0
for file in "$@"; do
  rows=$((rows + 1))
  status="" kind=""
  [[ -s $file ]] && IFS=$'\t' read -r status _ _ kind _ <"$file"
  case $status:$kind in
    PASS:killed) killed=$((killed + 1)) ;;
    PASS:equivalent) equivalent=$((equivalent + 1)) ;;
    PASS:waived) waived=$((waived + 1)) ;;
    *) undecided=$((undecided + 1)) ;;
  esac
done
echo "$title: $rows rows, $killed killed, $equivalent proved equivalent, $waived waived, $undecided not decided"

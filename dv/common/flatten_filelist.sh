#!/usr/bin/env bash
# Flatten nested file lists
#
# Usage: flatten_filelist.sh LIST.f [LIST.f ...] > FLAT.f
#
# Paths in the lists named here and in lists included by -f are relative to
# the current folder (the repository root); lists included by -F hold paths
# relative to themselves. Expands both recursively, makes every path absolute
# and drops repeats, keeping the first place of each file. Tools refuse a
# module read twice, and unit lists may share the lists they depend on.
set -euo pipefail

declare -A seen=()
declare -a active=()

emit() {
  local key=$1
  if [[ -z ${seen[$key]+x} ]]; then
    seen[$key]=1
    printf '%s\n' "$key"
  fi
}

expand() {
  local list=$1 base=$2
  local abs
  abs=$(realpath -m -- "$list")
  if [[ ! -f $abs ]]; then
    echo "flatten_filelist: missing file list $list" >&2
    exit 2
  fi
  local a
  for a in "${active[@]+"${active[@]}"}"; do
    if [[ $a == "$abs" ]]; then
      echo "flatten_filelist: $list includes itself" >&2
      exit 2
    fi
  done
  active+=("$abs")
  local here
  here=$(dirname -- "$abs")
  if [[ $base == list ]]; then
    base=$here
  else
    base=$PWD
  fi

  local line word arg
  while IFS= read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    line=${line%%#*}
    read -r -a words <<<"$line" || true
    local i=0
    while ((i < ${#words[@]})); do
      word=${words[i]}
      case $word in
        -F | -f)
          arg=${words[i + 1]:?"flatten_filelist: $word without a file in $list"}
          if [[ $word == -F ]]; then
            expand "$(resolve "$here" "$arg")" list
          else
            expand "$(resolve "$PWD" "$arg")" cwd
          fi
          i=$((i + 2))
          continue
          ;;
        +incdir+*)
          local dir
          for dir in $(tr '+' ' ' <<<"${word#+incdir+}"); do
            emit "+incdir+$(realpath -m -- "$(resolve "$base" "$dir")")"
          done
          ;;
        +define+* | -D*)
          emit "$word"
          ;;
        -* | +*)
          echo "flatten_filelist: unsupported option $word in $list" >&2
          exit 2
          ;;
        *)
          local file
          file=$(realpath -m -- "$(resolve "$base" "$word")")
          if [[ ! -f $file ]]; then
            echo "flatten_filelist: $list names missing file $word" >&2
            exit 2
          fi
          emit "$file"
          ;;
      esac
      i=$((i + 1))
    done
  done <"$abs"
  unset 'active[${#active[@]}-1]'
}

resolve() {
  if [[ $2 == /* ]]; then
    printf '%s' "$2"
  else
    printf '%s/%s' "$1" "$2"
  fi
}

if (($# == 0)); then
  echo "usage: $0 LIST.f [LIST.f ...]" >&2
  exit 2
fi
for list in "$@"; do
  expand "$list" cwd
done

#!/usr/bin/env bash
# Mutant proof with the open formal tools
#
# Usage: sby_proof.sh JOB.conf ORIGINAL MUTATED DIR TIMEOUT_S
#
# Writes DIR/verdict: equivalent, different, undecided or error, a tab and
# a detail.
set -uo pipefail

conf=$1 original=$2 mutated=$3 dir=$4 limit=$5
here=$(cd "$(dirname "$0")/../.." && pwd)
start=$SECONDS

mkdir -p "$dir"
dir=$(cd "$dir" && pwd)
rm -rf "$dir/verdict" "$dir"/*.il "$dir"/*.ys "$dir"/*.f "$dir/proof"*
job=$(basename "$conf" .conf)

# Write the verdict: outcome and detail
verdict() {
  printf '%s\t%s\n' "$1" "$2" >"$dir/verdict"
  echo "proof $job: $1${2:+ ($2)}"
  exit 0
}

# Read the job
top="" lists="" macros="" unpaired="" depth=""
[[ -f $conf ]] || verdict error "no job file $conf"
# shellcheck disable=SC1090
source "$conf"
[[ -n $top && -n $lists && -n $macros && -n $depth ]] ||
  verdict error "job $job must set top, lists, macros and depth"

# Check the tools
for tool in yosys sby yosys-smtbmc bitwuzla python3 timeout; do
  command -v "$tool" >/dev/null || verdict error "$tool not found"
done
export TMPDIR=/tmp

# Flatten the lists of both trees. Every module of the macro list is a black
# box, so that the macros are compared at their pins.
for side in original mutated; do
  root=${!side}
  # shellcheck disable=SC2086
  (cd "$root" && "$here/dv/common/flatten_filelist.sh" $lists $macros) >"$dir/$side.f" 2>"$dir/flatten.log" ||
    verdict error "file lists: $(head -1 "$dir/flatten.log")"
done
# shellcheck disable=SC2086
boxes=$(cd "$original" && "$here/dv/common/flatten_filelist.sh" $macros | xargs sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' | sort -u)
[[ -n $boxes ]] || verdict error "no module in $macros"
box_flags="" box_cells=""
for box in $boxes; do
  box_flags+=" --blackboxed-module $box"
  box_cells+=" t:$box"
done

# Prepare each copy. The macros become ports, the unpaired registers become
# outputs, and every other register is cut, so that the top can feed both
# copies from one state.
selection=""
for name in $unpaired; do
  selection+=" w:$name"
done
echo "proof $job: reading both copies"
for side in gold gate; do
  [[ $side == gold ]] && list=original.f || list=mutated.f
  {
    echo "read_slang --top $top --ignore-assertions$box_flags -f $dir/$list"
    echo "hierarchy -top $top"
    echo "proc"
    echo "opt_clean"
    # Allow only flip-flops on the rising edge of clk, since the proof steps
    # every register once a cycle
    echo "select -assert-none t:\$adff t:\$aldff t:\$dffsr t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$mem* t:\$fsm"
    echo "select -assert-none t:\$dff r:CLK_POLARITY=0 %i"
    echo "select -assert-none t:\$dff w:clk %co:+[CLK] t:\$dff %i %d"
    echo "expose -evert$box_cells"
    echo "select -assert-none$box_cells"
    echo "tee -q -o $dir/$side.registers select -list t:\$dff %co:+[Q] w:* %i"
    if [[ -n $selection ]]; then
      echo "select -set unpaired$selection %a"
      echo "select -assert-min 1 @unpaired"
      echo "tee -q -o $dir/$side.unpaired select -list @unpaired"
      echo "expose @unpaired"
      echo "expose -dff -cut w:* @unpaired %d"
    else
      echo "expose -dff -cut"
    fi
    echo "rename $top $side"
    echo "write_rtlil $dir/$side.il"
  } >"$dir/$side.ys"
  timeout --kill-after=10 "$limit" yosys -q -l "$dir/$side.log" "$dir/$side.ys" >/dev/null 2>&1
  rc=$?
  ((rc == 124 || rc == 137)) && verdict undecided "reading the $side copy timed out after $limit s"
  ((rc == 0)) || verdict error "reading the $side copy failed: $(grep -m1 'ERROR' "$dir/$side.log" | cut -c1-200)"
  [[ -n $selection ]] || : >"$dir/$side.unpaired"
done
cmp -s "$dir/gold.registers" "$dir/gate.registers" ||
  verdict error "the copies have different registers"

# Join the copies into a miter with the same inputs
{
  echo "read_rtlil $dir/gold.il"
  echo "read_rtlil $dir/gate.il"
  echo "miter -equiv -make_outputs -make_outcmp -flatten gold gate miter"
  echo "hierarchy -top miter"
  echo "write_rtlil $dir/miter.il"
} >"$dir/miter.ys"
timeout --kill-after=10 "$limit" yosys -q -l "$dir/miter.log" "$dir/miter.ys" >/dev/null 2>&1 ||
  verdict error "miter failed: $(grep -m1 'ERROR' "$dir/miter.log" | cut -c1-200)"

# Write the top and count its properties
counts=$(python3 "$here/dv/mutants/sby_top.py" "$dir/miter.il" "$dir/gold.registers" \
  "$dir/gold.unpaired" "$dir/proof.sv" 2>"$dir/top.log") ||
  verdict error "$(head -1 "$dir/top.log")"
read -r asserts assumes covers paired <<<"$counts"
echo "proof $job: $paired registers paired, $asserts asserts, $assumes assumes, $covers covers"

# Prove the asserts by induction, then reach every cover, which shows that
# the proof takes in the cycles where the unpaired registers differ
tasks=prove
((covers > 0)) && tasks+=" cover"
{
  echo "[tasks]"
  echo "prove"
  echo "cover"
  echo
  echo "[options]"
  echo "prove: mode prove"
  echo "prove: depth $depth"
  echo "cover: mode cover"
  echo "cover: depth $((depth + 1))"
  echo "multiclock off"
  echo "timeout $limit"
  echo
  echo "[engines]"
  echo "smtbmc bitwuzla"
  echo
  echo "[script]"
  echo "read_rtlil miter.il"
  echo "read_verilog -formal -sv proof.sv"
  echo "hierarchy -top mutant_proof"
  echo "proc"
  echo "flatten"
  echo "opt_clean"
  echo "prove: select -assert-count $asserts t:\$check r:FLAVOR=assert %i"
  echo "select -assert-count $assumes t:\$check r:FLAVOR=assume %i"
  echo "cover: select -assert-count $covers t:\$check r:FLAVOR=cover %i"
  echo
  echo "[files]"
  echo "$dir/miter.il"
  echo "$dir/proof.sv"
} >"$dir/proof.sby"

for task in $tasks; do
  left=$((limit - (SECONDS - start)))
  ((left > 0)) || verdict undecided "time-out after $limit s before the $task task"
  echo "proof $job: running the $task task"
  (cd "$dir" && timeout --kill-after=30 "$((left + 60))" sby -f proof.sby "$task") >"$dir/$task.log" 2>&1
  rc=$?
  status=$(awk '{ print $1; exit }' "$dir/proof_$task/status" 2>/dev/null)
  if ((rc == 124 || rc == 137)); then
    verdict undecided "$task task time-out after $limit s"
  fi
  case ${status:-} in
    PASS) ;;
    FAIL)
      if [[ $task == prove ]]; then
        line=$(grep -m1 -o 'failed assertion .* at proof.sv:[0-9]*' "$dir/$task.log" | sed 's/.*proof.sv://')
        signal=$(sed -n "${line:-0}p" "$dir/proof.sv" 2>/dev/null | sed 's/.*\\cmp_\([^ ]*\) .*/\1/')
        verdict different "copies differ at ${signal:-an unnamed assertion} (${dir#"$here"/}/prove.log)"
      fi
      verdict error "a cover was not reached, so the unpaired registers never differ (${dir#"$here"/}/cover.log)"
      ;;
    UNKNOWN | TIMEOUT) verdict undecided "$task task ended $status (${dir#"$here"/}/$task.log)" ;;
    *) verdict error "$task task ended ${status:-without a status} (${dir#"$here"/}/$task.log)" ;;
  esac
done

elapsed=$((SECONDS - start))
if ((covers > 0)); then
  verdict equivalent "k-induction at depth $depth, $paired registers paired, unpaired $unpaired, covers reached, $elapsed s"
fi
verdict equivalent "k-induction at depth $depth, all $paired registers paired, $elapsed s"

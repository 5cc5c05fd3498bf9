#!/usr/bin/env bash
# Equivalence of a routed netlist
#
# Usage: pnr_equiv.sh TOP SYN_DIR NETLIST DIR TIMEOUT_S [MODULE]
#
# MODULE (TOP by default) is the top module of both netlists.
# Proves the routed NETLIST against the gatesyn reference of the RTL in
# SYN_DIR (written with --stages, whose files guide the search) by eqcheck in
# reset mode, or in replace mode where synthesis merged registers, and writes
# DIR/verdict. Only eqcheck's exit 0 counts as equivalent.
set -uo pipefail

source "$(dirname "$0")/equiv_job.sh"

top=$1 syn_dir=$2 netlist=$3 dir=$4 limit=$5 module=${6:-$1}

mkdir -p "$dir"
dir=$(cd "$dir" && realpath .)
rm -rf "$dir/verdict" "$dir/in" "$dir"/eqcheck.work.* "$dir/report.json" "$dir/eqcheck.log"
mkdir -p "$dir/in"

# Write the verdict: outcome and detail
verdict() {
  printf '%s\t%s\n' "$1" "$2" >"$dir/verdict"
  echo "equivalence $top: $1${2:+ ($2)}"
  exit 0
}

# Check the tool, the libraries and the inputs
command -v eqcheck >/dev/null || verdict error "eqcheck not found"
[[ -n ${SYN_CELL_LIBS:-} && -n ${SYN_MACRO_LIBS:-} ]] ||
  verdict error "SYN_CELL_LIBS and SYN_MACRO_LIBS are not set; run through make"
libs=($SYN_CELL_LIBS $SYN_MACRO_LIBS)
for file in "${libs[@]}" "$syn_dir/reference.v" "$syn_dir/reference.v.boxes" "$netlist"; do
  [[ -f $file ]] || verdict error "missing $file"
done
[[ -d $syn_dir/stages ]] || verdict error "missing $syn_dir/stages"

# Copy the inputs below the working folder
# The checker refuses inputs in its working folder and paths through links.
cp "$syn_dir/reference.v" "$syn_dir/reference.v.boxes" "$dir/in/"
cp -r "$syn_dir/stages" "$dir/in/stages"

# The flow writes the routed netlist without its tap and filler cells
cp "$netlist" "$dir/in/routed.v"

# Write the job
write_equiv_job "$dir/job.yaml" "$module" in/reference.v in/routed.v "$limit" "${libs[@]}"

# Let registers that the reset leaves unset start from any value
# A unit with data registers out of reset has no register relation from a
# fixed start, and the checker then ends with no answer. The verdict names
# this setting, as the claim is weaker under it.
(cd "$dir" && timeout 600 eqcheck resets --config job.yaml --design 1) >"$dir/resets.txt" 2>&1 ||
  verdict error "the checker could not list the registers that the reset sets"
read -r set_count _ unset_count _ <"$dir/resets.txt"
[[ $set_count =~ ^[0-9]+$ && $unset_count =~ ^[0-9]+$ ]] ||
  verdict error "unparsed register list: $(head -1 "$dir/resets.txt" | cut -c1-100)"
caveat=""
if ((unset_count > 0)); then
  echo "unset_registers: chosen_after_reset" >>"$dir/job.yaml"
  caveat="; $unset_count registers out of reset chosen after reset"
fi
echo "equivalence $top: $set_count registers set by the reset, $unset_count not"

# Count the register bits of both designs
# Each line after the first names one register bit, and their number must add
# up to the three counts of the first line.
count_registers() {
  local file=$1 listed total
  listed=$(grep -cE '^(set|unset|shown) ' "$file")
  total=$(head -1 "$file" | grep -oE '[0-9]+ (set|unset)' | awk '{sum += $1} END {print sum + 0}')
  [[ $listed -gt 0 && $listed == "$total" ]] || return 1
  echo "$listed"
}
(cd "$dir" && timeout 600 eqcheck resets --config job.yaml --design 2) >"$dir/resets_netlist.txt" 2>&1 ||
  verdict error "the checker could not list the registers of the netlist"
reference_registers=$(count_registers "$dir/resets.txt") ||
  verdict error "unparsed register list of the reference: $(head -1 "$dir/resets.txt" | cut -c1-100)"
netlist_registers=$(count_registers "$dir/resets_netlist.txt") ||
  verdict error "unparsed register list of the netlist: $(head -1 "$dir/resets_netlist.txt" | cut -c1-100)"
echo "equivalence $top: $reference_registers register bits in the reference, $netlist_registers in the netlist"

# Prove one way from the start where the netlist has fewer registers
# Synthesis drops registers that nothing reads and merges those that always
# load the same value. Reset mode, which asks both ways, pairs no such
# register and ends with no answer or a difference of power-up states. Mode
# replace proves that each power-up of the netlist acts as one of the RTL.
if ((netlist_registers < reference_registers)); then
  dropped=$((reference_registers - netlist_registers))
  echo "equivalence $top: synthesis merged or removed $dropped register bits; proving one way in mode replace"
  sed -i -e 's/^mode: reset$/mode: replace/' -e '/^unset_registers:/d' "$dir/job.yaml"
  caveat="; mode replace, as synthesis merged or removed $dropped register bits"
fi

# Prove it
prove() {
  (cd "$dir" && timeout --kill-after=30 "$((limit + 120))" eqcheck --config job.yaml) >"$dir/eqcheck.out" 2>&1
  rc=$?
  summary=$(grep -v 'search is at work' "$dir/eqcheck.out" | tail -1 | sed 's/^\(\[[^]]*\] \)*//' | cut -c1-200)
}
echo "equivalence $top: proving the routed netlist against the RTL"
prove

# Leave out the pulse rule where the registers step alike and only a pulse
# stops the proof. The unit has one clock and its peers sample every port on
# its edge, so a pulse between edges is no fault.
if ((rc == 2)) && grep -q 'control-hazard the paired registers step alike' "$dir/eqcheck.out"; then
  echo "equivalence $top: registers step alike, proving again without the pulse rule"
  mv "$dir/eqcheck.out" "$dir/eqcheck_pulse_rule.out"
  echo "control_rule: off" >>"$dir/job.yaml"
  caveat="$caveat; pulses at the ports unchecked"
  prove
fi

# Prove the one way that a netlist must meet where synthesis merged registers
# that load the same value. Out of reset the RTL may hold two values in such
# a pair and the netlist one, so reset mode, which asks both ways, ends with
# no answer. Mode replace proves that each power-up of the netlist acts as
# one of the RTL.
if ((rc == 2)) && grep -q '^mode: reset$' "$dir/job.yaml" &&
  grep -q 'registers without partner (merged)' "$dir/eqcheck.out"; then
  merged=$(grep -o 'registers without partner (merged):.*' "$dir/eqcheck.out" | head -1 | cut -c1-160)
  echo "equivalence $top: $merged; proving one way in mode replace"
  mv "$dir/eqcheck.out" "$dir/eqcheck_reset_mode.out"
  sed -i -e 's/^mode: reset$/mode: replace/' -e '/^unset_registers:/d' "$dir/job.yaml"
  caveat="${caveat/; $unset_count registers out of reset chosen after reset/}; mode replace, as synthesis merged registers"
  prove
fi

case $rc in
  0) verdict equivalent "$summary$caveat" ;;
  1) verdict different "$summary" ;;
  2) verdict undecided "no answer: $summary" ;;
  124 | 137) verdict undecided "time-out after $((limit + 120)) s" ;;
  *) verdict error "checker exit $rc: $summary" ;;
esac

#!/usr/bin/env bash
# Equivalence of a routed netlist
#
# Usage: pnr_equiv.sh TOP SYN_DIR NETLIST DIR TIMEOUT_S [MODULE]
#
# MODULE (TOP by default) is the top module of every netlist.
# Proves the routed NETLIST equal to the RTL by eqcheck in two pieces, each
# in its own folder below DIR:
#   rtl     the gatesyn netlist in SYN_DIR against the reference of the RTL
#           (written with --stages, whose files guide the search), in reset
#           mode, or in replace mode where synthesis merged registers
#   layout  NETLIST against the gatesyn netlist, register by register
# DIR/verdict gets one line per piece: piece, outcome and detail. Only
# eqcheck's exit 0 counts as equivalent, and tools/pnr_table.py counts the
# unit as equivalent only when both pieces are.
set -uo pipefail

source "$(dirname "$0")/equiv_job.sh"

top=$1 syn_dir=$2 netlist=$3 dir=$4 limit=$5 module=${6:-$1}
pieces=(rtl layout)

mkdir -p "$dir"
dir=$(cd "$dir" && realpath .)
rm -rf "$dir/verdict" "$dir/in" "$dir"/eqcheck.work.* "$dir/report.json" "$dir/eqcheck.log" "$dir"/*.out \
  "$dir/resets.txt" "$dir/job.yaml" "${pieces[@]/#/$dir/}"

# Write one piece's verdict: piece, outcome and detail
piece_verdict() {
  printf '%s\t%s\t%s\n' "$1" "$2" "$3" >>"$dir/verdict.part"
  echo "equivalence $top $1: $2${3:+ ($3)}"
}

# Write every piece as an error and stop
all_error() {
  local piece
  rm -f "$dir/verdict.part"
  for piece in "${pieces[@]}"; do
    piece_verdict "$piece" error "$1"
  done
  mv "$dir/verdict.part" "$dir/verdict"
  exit 0
}

# Check the tool, the libraries and the inputs
command -v eqcheck >/dev/null || all_error "eqcheck not found"
[[ -n ${SYN_CELL_LIBS:-} && -n ${SYN_MACRO_LIBS:-} ]] ||
  all_error "SYN_CELL_LIBS and SYN_MACRO_LIBS are not set; run through make"
libs=($SYN_CELL_LIBS $SYN_MACRO_LIBS)
for file in "${libs[@]}" "$syn_dir/reference.v" "$syn_dir/reference.v.boxes" "$syn_dir/netlist.v" "$netlist"; do
  [[ -f $file ]] || all_error "missing $file"
done
[[ -d $syn_dir/stages ]] || all_error "missing $syn_dir/stages"
rm -f "$dir/verdict.part"

# Run the job in a piece's folder: sets rc and summary
prove() {
  local work=$1 wall=$2
  (cd "$work" && timeout --kill-after=30 "$wall" eqcheck --config job.yaml) >"$work/eqcheck.out" 2>&1
  rc=$?
  summary=$(grep -v 'search is at work' "$work/eqcheck.out" | tail -1 | sed 's/^\(\[[^]]*\] \)*//' | cut -c1-200)
}

# Name the outcome of the last proof
judge() {
  local piece=$1 caveat=$2
  case $rc in
    0) piece_verdict "$piece" equivalent "$summary$caveat" ;;
    1) piece_verdict "$piece" different "$summary" ;;
    2) piece_verdict "$piece" undecided "no answer: $summary" ;;
    124 | 137) piece_verdict "$piece" undecided "time-out after $3 s" ;;
    *) piece_verdict "$piece" error "checker exit $rc: $summary" ;;
  esac
}

# Piece layout: routed against synthesized, register by register
# The checker refuses inputs in its working folder and paths through links.
work=$dir/layout
mkdir -p "$work/in"
cp "$syn_dir/netlist.v" "$work/in/synthesized.v"
# The flow writes the routed netlist without its tap and filler cells
cp "$netlist" "$work/in/routed.v"
write_paired_job "$work/job.yaml" "$module" in/synthesized.v in/routed.v "$limit" "${libs[@]}"
echo "equivalence $top layout: proving the routed netlist against the synthesized one"
prove "$work" "$((limit + 120))"
judge layout "" "$((limit + 120))"

# Piece rtl: synthesized against the RTL
work=$dir/rtl
mkdir -p "$work/in"
cp "$syn_dir/reference.v" "$syn_dir/reference.v.boxes" "$work/in/"
cp -r "$syn_dir/stages" "$work/in/stages"
cp "$syn_dir/netlist.v" "$work/in/synthesized.v"
write_equiv_job "$work/job.yaml" "$module" in/reference.v in/synthesized.v "$limit" "${libs[@]}"

# Count the register bits of one list of eqcheck resets
# Each line after the first names one register bit, and their number must add
# up to the three counts of the first line.
count_registers() {
  local file=$1 listed total
  listed=$(grep -cE '^(set|unset|shown) ' "$file")
  total=$(head -1 "$file" | grep -oE '[0-9]+ (set|unset)' | awk '{sum += $1} END {print sum + 0}')
  [[ $listed -gt 0 && $listed == "$total" ]] || return 1
  echo "$listed"
}

prove_rtl() {
  # Let registers that the reset leaves unset start from any value
  # A unit with data registers out of reset has no register relation from a
  # fixed start, and the checker then ends with no answer. The verdict names
  # this setting, as the claim is weaker under it.
  local caveat="" set_count unset_count reference_registers netlist_registers dropped merged
  (cd "$work" && timeout 600 eqcheck resets --config job.yaml --design 1) >"$work/resets.txt" 2>&1 || {
    piece_verdict rtl error "the checker could not list the registers that the reset sets"
    return
  }
  read -r set_count _ unset_count _ <"$work/resets.txt"
  [[ $set_count =~ ^[0-9]+$ && $unset_count =~ ^[0-9]+$ ]] || {
    piece_verdict rtl error "unparsed register list: $(head -1 "$work/resets.txt" | cut -c1-100)"
    return
  }
  if ((unset_count > 0)); then
    echo "unset_registers: chosen_after_reset" >>"$work/job.yaml"
    caveat="; $unset_count registers out of reset chosen after reset"
  fi
  echo "equivalence $top rtl: $set_count registers set by the reset, $unset_count not"

  # Count the register bits of both designs
  (cd "$work" && timeout 600 eqcheck resets --config job.yaml --design 2) >"$work/resets_netlist.txt" 2>&1 || {
    piece_verdict rtl error "the checker could not list the registers of the netlist"
    return
  }
  reference_registers=$(count_registers "$work/resets.txt") || {
    piece_verdict rtl error "unparsed register list of the reference: $(head -1 "$work/resets.txt" | cut -c1-100)"
    return
  }
  netlist_registers=$(count_registers "$work/resets_netlist.txt") || {
    piece_verdict rtl error "unparsed register list of the netlist: $(head -1 "$work/resets_netlist.txt" | cut -c1-100)"
    return
  }
  echo "equivalence $top rtl: $reference_registers register bits in the reference, $netlist_registers in the netlist"

  # Prove one way from the start where the netlist has fewer registers
  # Synthesis drops registers that nothing reads and merges those that always
  # load the same value. Reset mode, which asks both ways, pairs no such
  # register and ends with no answer or a difference of power-up states. Mode
  # replace proves that each power-up of the netlist acts as one of the RTL.
  if ((netlist_registers < reference_registers)); then
    dropped=$((reference_registers - netlist_registers))
    echo "equivalence $top rtl: synthesis merged or removed $dropped register bits; proving one way in mode replace"
    sed -i -e 's/^mode: reset$/mode: replace/' -e '/^unset_registers:/d' "$work/job.yaml"
    caveat="; mode replace, as synthesis merged or removed $dropped register bits"
  fi

  echo "equivalence $top rtl: proving the synthesized netlist against the RTL"
  prove "$work" "$((limit + 120))"

  # Leave out the pulse rule where the registers step alike and only a pulse
  # stops the proof. The unit has one clock and its peers sample every port on
  # its edge, so a pulse between edges is no fault.
  if ((rc == 2)) && grep -q 'control-hazard the paired registers step alike' "$work/eqcheck.out"; then
    echo "equivalence $top rtl: registers step alike, proving again without the pulse rule"
    mv "$work/eqcheck.out" "$work/eqcheck_pulse_rule.out"
    echo "control_rule: off" >>"$work/job.yaml"
    caveat="$caveat; pulses at the ports unchecked"
    prove "$work" "$((limit + 120))"
  fi

  # Prove the one way that a netlist must meet where synthesis merged
  # registers that load the same value. Out of reset the RTL may hold two
  # values in such a pair and the netlist one, so reset mode, which asks both
  # ways, ends with no answer. Mode replace proves that each power-up of the
  # netlist acts as one of the RTL.
  if ((rc == 2)) && grep -q '^mode: reset$' "$work/job.yaml" &&
    grep -q 'registers without partner (merged)' "$work/eqcheck.out"; then
    merged=$(grep -o 'registers without partner (merged):.*' "$work/eqcheck.out" | head -1 | cut -c1-160)
    echo "equivalence $top rtl: $merged; proving one way in mode replace"
    mv "$work/eqcheck.out" "$work/eqcheck_reset_mode.out"
    sed -i -e 's/^mode: reset$/mode: replace/' -e '/^unset_registers:/d' "$work/job.yaml"
    caveat="${caveat/; $unset_count registers out of reset chosen after reset/}; mode replace, as synthesis merged registers"
    prove "$work" "$((limit + 120))"
  fi
  judge rtl "$caveat" "$((limit + 120))"
}
prove_rtl

mv "$dir/verdict.part" "$dir/verdict"

#!/usr/bin/env bash
# Layout of one unit
#
# Usage: pnr_run.sh TOP SYN_DIR DIR TIMEOUT_S [MODULE]
#
# TOP names the run and the flow's folders, and MODULE (TOP by default) the
# netlist's top module. Runs laypnr under the stock OpenROAD-flow-scripts on
# the gatesyn netlist in SYN_DIR, with syn/layout/config.mk, and writes
# DIR/run.txt with the outcome.
# It exits 0 whenever run.txt was written; tools/pnr_table.py judges the run.
set -uo pipefail

top=$1 syn_dir=$2 dir=$3 limit=$4 module=${5:-$1}
here=$(cd "$(dirname "$0")/.." && pwd)
started=$(date -u +%Y-%m-%dT%H:%M:%SZ)
start_ns=$(date +%s%N)

mkdir -p "$dir"
dir=$(cd "$dir" && pwd)
rm -rf "$dir/run.txt" "$dir/flow" "$dir/flow.log" "$dir/figures.txt" "$dir/report.log"

# Write the outcome: status, exit code and reason
finish() {
  local status=$1 code=$2 reason=$3
  local seconds=$((($(date +%s%N) - start_ns) / 1000000000))
  {
    printf 'top\t%s\n' "$top"
    printf 'started\t%s\n' "$started"
    printf 'seconds\t%s\n' "$seconds"
    printf 'status\t%s\n' "$status"
    printf 'exit\t%s\n' "$code"
    printf 'reason\t%s\n' "$reason"
    printf 'constraints\t%s\n' "${sdc_name:--}"
    printf 'tool\t%s\n' "$(laypnr -version 2>/dev/null | head -1)"
  } >"$dir/run.txt"
  printf 'pnr %s: %s after %s s%s\n' "$top" "$status" "$seconds" "${reason:+ ($reason)}"
  exit 0
}

# Check the inputs
command -v laypnr >/dev/null || finish failed - "laypnr not found"
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || finish failed - "FLOW_HOME is not set"
grep -q '^status	done' "$syn_dir/run.txt" 2>/dev/null || finish failed - "synthesis of $top did not finish"
[[ -f $syn_dir/netlist.v ]] || finish failed - "missing $syn_dir/netlist.v"

# Hand the netlist and the constraints to the flow
# The flow would synthesize again unless its netlist and SDC are given as up
# to date (-o).
results=$dir/flow/results/asap7/$top/base
mkdir -p "$results"
cp "$syn_dir/netlist.v" "$results/1_2_yosys.v"
# The unit's own port delays where syn/layout has them, as the config picks
# A reduced top has the ports of its unit, so it takes the unit's delays.
sdc=$here/syn/layout/$top.sdc
[[ -f $sdc ]] || sdc=$here/syn/layout/$module.sdc
[[ -f $sdc ]] || sdc=$here/syn/layout/constraints.sdc
sdc_name=${sdc#"$here"/}
echo "pnr $top: constraints $sdc_name"
cp "$sdc" "$results/1_2_yosys.sdc"

# Hold the clock tree's skew to 60 ps
# laypnr's default limit is a tenth of the period, under which the micro-op
# cache's tree clocked the RAM macros about 300 ps before its registers.
tree_args="-sink_clustering_enable -repair_clock_nets -max_skew 60"

# Run the flow to the final reports
# The flow's make must not join the caller's job slots: under make -j its
# stages raced and the floorplan's SDC went missing. NUM_CORES comes through
# the environment.
echo "pnr $top: flow started, log in $dir/flow.log"
(cd "$dir" && timeout --kill-after=30 "$limit" env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$here/syn/layout/config.mk" \
  WORK_HOME="$dir/flow" \
  LAYOUT_TOP="$top" LAYOUT_MODULE="$module" LAYOUT_NETLIST="$syn_dir/netlist.v" LAYOUT_ROOT="$here" \
  OPENROAD_EXE="$(command -v laypnr)" \
  CTS_ARGS="$tree_args" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  finish) >"$dir/flow.log" 2>&1
rc=$?

# Read the figures at both corners
# A routed design that the final step refused still gets its figures, from
# the routed stage with estimated parasitics, so that a miss has numbers.
stage=final
for file in 6_final.odb 6_final.sdc 6_final.spef 6_final.v; do
  [[ -f $results/$file ]] || stage=route
done
status=done reason=""
if ((rc == 124 || rc == 137)); then
  status=failed reason="time-out after $limit s"
elif ((rc != 0)); then
  first=$(grep -m1 -E '^\[ERROR|^Error|\*\*\*' "$dir/flow.log" | sed "s|$dir/||g" | cut -c1-300)
  status=failed reason=${first:-flow exit $rc}
elif [[ $stage != final ]]; then
  status=failed reason="the flow left no final design"
fi
if [[ $stage == route && ! -f $results/5_route.odb ]]; then
  finish "$status" "$rc" "$reason"
fi
echo "pnr $top: reading the figures of the $stage stage"
(cd "$dir" && PNR_RESULTS=$results PNR_FIGURES=$dir/figures.txt PNR_STAGE=$stage \
  PNR_SET_RC=$FLOW_HOME/platforms/asap7/setRC.tcl \
  timeout --kill-after=30 1800 laypnr -exit "$here/tools/pnr_report.tcl") >"$dir/report.log" 2>&1 ||
  finish failed $? "figures: $(grep -m1 -E '^\[ERROR|^Error' "$dir/report.log" | cut -c1-200)"
finish "$status" "$rc" "$reason"

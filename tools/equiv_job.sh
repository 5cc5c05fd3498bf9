#!/usr/bin/env bash
# Equivalence job file, sourced by the equivalence scripts

# Write the job's Liberty list on one line
write_job_libraries() {
  local separator="" lib
  printf "liberty_files: ["
  for lib in "$@"; do
    printf "%s'%s'" "$separator" "$lib"
    separator=", "
  done
  echo "]"
}

# Write the reports and limits that every job ends with
write_job_tail() {
  local limit=$1
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
  echo "budget_wall_s: $limit"
  echo "threads: ${SYN_THREADS:-2}"
}

# write_equiv_job FILE TOP REFERENCE NETLIST LIMIT_S LIB...
# REFERENCE and NETLIST are paths below the job's folder, whose .boxes file
# comes with the reference.
write_equiv_job() {
  local file=$1 top=$2 reference=$3 netlist=$4 limit=$5
  shift 5
  {
    echo "input_paths:"
    echo "  - ['$reference', '$reference.boxes']"
    echo "  - ['$netlist', '$reference.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    write_job_libraries "$@"
    echo "mode: reset"
    echo "reset: {${SYN_RESET:-rst_n}: 0}"
    echo "reset_cycles: 1"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    echo "hints: ['in/stages']"
    write_job_tail "$limit"
  } >"$file"
}

# Job of two netlists whose registers pair by name, sourced likewise
#
# write_paired_job FILE TOP GOLDEN NETLIST LIMIT_S LIB...
# Layout keeps every register name of synthesis, so the proof is register by
# register and needs neither a reset nor hints.
write_paired_job() {
  local file=$1 top=$2 golden=$3 netlist=$4 limit=$5
  shift 5
  {
    echo "input_paths: ['$golden', '$netlist']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    write_job_libraries "$@"
    echo "registers: paired"
    echo "clock: ['clk']"
    write_job_tail "$limit"
  } >"$file"
}

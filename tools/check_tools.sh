#!/usr/bin/env bash
# Check that every tool the checks call is on PATH
set -u

missing=0
for tool in poppy gatesyn verilator verilator_coverage slang verible-verilog-format sby yosys \
  riscv64-unknown-elf-gcc qemu-system-riscv64; do
  if path=$(command -v "$tool"); then
    echo "found $tool at $path"
  else
    echo "check_tools: $tool not found"
    missing=1
  fi
done
exit $missing

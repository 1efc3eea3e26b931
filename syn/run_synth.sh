#!/usr/bin/env bash
# usage: syn/run_synth.sh [work directory] [design], default build/sched sched
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${1:-$root/build/sched}")
design=${2:-sched}
config=$root/syn/$design/config.mk
top=$(sed -n "s/^export DESIGN_NAME = //p" "$config")

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
mkdir -p "$work"

# abc hangs with a long TMPDIR or a dumb terminal
TMPDIR=$(mktemp -d /tmp/mvs.XXXXXX)
export TMPDIR
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi
trap 'rm -rf "$TMPDIR"' EXIT

make -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$work" MV_ROOT="$root" synth

# setup timing of the synthesized netlist at the slow corner
results=$work/results/asap7/$design/base
reports=$work/reports/asap7/$design/base
libs=$(make -s -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$work" MV_ROOT="$root" \
  print-WC_NLDM_LIB_FILES | sed -n "s/^WC_NLDM_LIB_FILES: //p")

{
  for lib in $libs; do
    echo "read_liberty $lib"
  done
  echo "read_verilog $results/1_2_yosys.v"
  echo "link_design $top"
  echo "read_sdc $root/syn/$design/constraints.sdc"
  echo "report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1"
  echo "report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] -digits 1"
  echo "report_worst_slack -max -digits 1"
  echo "report_tns -digits 1"
  echo "exit"
} > "$work/${design}_timing.tcl"

sta -no_splash "$work/${design}_timing.tcl" | tee "$reports/${design}_timing.txt"
grep -E "Chip area|cells$" "$reports/synth_stat.txt" | head -5

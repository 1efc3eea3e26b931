#!/usr/bin/env bash
# usage: syn/run_sta.sh work-directory design [report-name [extra sdc files]]
# setup timing of the synthesized netlist at the slow corner
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "$1")
design=$2
name=${3:-timing}
shift $(($# > 3 ? 3 : $#))
config=$root/syn/$design/config.mk
top=$(sed -n "s/^export DESIGN_NAME = //p" "$config")
results=$work/results/asap7/$design/base
reports=$work/reports/asap7/$design/base

flow_var() {
  make -s -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$work" MV_ROOT="$root" \
    "print-$1" | sed -n "s/^$1: //p"
}

# library paths can be relative to the flow directory
libs=$(cd "$FLOW_HOME" && realpath $(flow_var WC_NLDM_LIB_FILES) $(flow_var ADDITIONAL_LIBS))

{
  for lib in $libs; do
    echo "read_liberty $lib"
  done
  echo "read_verilog $results/1_2_yosys.v"
  echo "link_design $top"
  echo "read_sdc $root/syn/$design/constraints.sdc"
  for sdc in "$@"; do
    echo "read_sdc $(realpath "$sdc")"
  done
  echo "source $root/syn/report.tcl"
  echo "exit"
} > "$work/${design}_$name.tcl"

sta -no_splash -exit "$work/${design}_$name.tcl" > "$reports/${design}_$name.txt"
grep -A11 "^worst paths of" "$reports/${design}_$name.txt"
grep -E "^(worst slack|tns)" "$reports/${design}_$name.txt"
grep -m 3 -E "Chip area|cells$" "$reports/synth_stat.txt"

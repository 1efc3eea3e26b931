#!/usr/bin/env bash
# usage: syn/run_synth.sh [work directory] [design], default build/sched sched
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${1:-$root/build/sched}")
design=${2:-sched}
config=$root/syn/$design/config.mk

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
mkdir -p "$work"

# abc hangs with a long TMPDIR or a dumb terminal
TMPDIR=$(mktemp -d /tmp/mvs.XXXXXX)
export TMPDIR
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi
trap 'rm -rf "$TMPDIR"' EXIT

start=$(date +%s)
make -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$work" MV_ROOT="$root" synth
echo "synthesis run time: $(($(date +%s) - start)) s"

"$root/syn/run_sta.sh" "$work" "$design"

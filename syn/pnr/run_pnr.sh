#!/usr/bin/env bash
# usage: syn/pnr/run_pnr.sh block [work directory [flow target]]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
block=$1
work=$(realpath -m "${2:-$root/build/pnr/$block}")
target=${3:-finish}
config=$root/syn/pnr/$block/config.mk

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
mkdir -p "$work"

# abc hangs with a long TMPDIR or a dumb terminal
TMPDIR=$(mktemp -d /tmp/mvp.XXXXXX)
export TMPDIR
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi
trap 'rm -rf "$TMPDIR"' EXIT

start=$(date +%s)
make -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$work" MV_ROOT="$root" "$target"
echo "layout run time: $(($(date +%s) - start)) s"

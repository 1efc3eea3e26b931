#!/usr/bin/env bash
# usage: formal/mv_weight_lane_equiv.sh reference-commit build [work directory]
#
# Proves mv_weight_lane of the worktree cycle-equivalent to the lane of a
# reference commit. The induction step is yosys equiv_simple and
# equiv_induct over every pair of equally named signals, the base case a
# SymbiYosys bounded check of the same pairs from power-up and reset.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
reference=${1:?reference commit}
build=${2:?build: formal, small or large}
work=$(realpath -m "${3:-$root/build/formal/lane_equiv_$build}")

case $build in
  formal) define=MV_BUILD_FORMAL outputs=4 ;;
  small) define=MV_BUILD_SMALL outputs=8 ;;
  large) define=MV_BUILD_LARGE outputs=8 ;;
  *) echo "unknown build $build" >&2; exit 2 ;;
esac
entries=$((outputs * 8))

# equal induction and base depths, so the base covers every step the induction assumes
depth=4

rm -rf "$work"
mkdir -p "$work"
cd "$work"

git -C "$root" show "$reference:rtl/weight/mv_weight_lane.sv" |
  sed 's/^module mv_weight_lane$/module mv_weight_lane_reference/' >reference.sv
grep -q '^module mv_weight_lane_reference$' reference.sv

# both sides get the same wrapper, so every internal name matches
for side in gold gate; do
  lane=mv_weight_lane
  [ $side = gold ] && lane=mv_weight_lane_reference
  cat <<EOF
module mv_weight_lane_${side}_top
  import mv_pkg::*;
#(
    parameter int Outputs = 8
) (
    input logic clk,
    input logic reset_request,
    input phase_t phase,
    input slot_count_t slot_count,
    input logic [RateShiftWidth-1:0] rate_shift,
    input logic [CeilingWidth-1:0] length_ceiling,
    input logic [RateWidth-1:0] rate_floor,
    input logic [AgeWidth-1:0] age_limit,
    input tier_t [NumClasses-1:0] class_tier,
    input logic arrival_valid,
    input logic arrival_dropped,
    input class_t arrival_class,
    input logic [Outputs-1:0] arrival_bitmap,
    input logic [Outputs-1:0][NumClasses-1:0] head_change,
    input len_t class_len[Outputs][NumClasses],
    output key_t class_key[Outputs][NumClasses]
);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q && !reset_request;

  $lane #(
      .Outputs(Outputs)
  ) lane (.*);

endmodule

EOF
done >pair.sv

sources="$root/rtl/pkg/mv_pkg.sv $root/rtl/common/mv_ram_1r1w.sv $root/rtl/weight/mv_weight_log.sv \
$root/rtl/weight/mv_weight_decay.sv $root/rtl/weight/mv_weight_lane.sv"
read="read_slang --no-implicit-memories -D $define $sources $work/reference.sv $work/pair.sv \
--top mv_weight_lane_gold_top --top mv_weight_lane_gate_top -G Outputs=$outputs"
prepare="proc
setattr -mod -unset top
flatten
memory -nomap
memory_map
opt_clean"

# induction step, each named pair assumed equal in the cycles before
cat >induction.ys <<EOF
$read
$prepare
equiv_make mv_weight_lane_gold_top mv_weight_lane_gate_top equiv
hierarchy -top equiv
equiv_struct -icells -fwd
equiv_simple -seq $depth
equiv_induct -seq $depth
equiv_status -assert
EOF

# base case from power-up in reset; flops without reset start at zero on both
# sides, and the refresh selection at its reset value
cat >base.sby <<EOF
[options]
mode bmc
depth $((depth + 1))

[engines]
smtbmc bitwuzla

[script]
$read
$prepare
setattr -set init ${entries}'d1 mv_weight_lane_gate_top/w:lane.refresh_select_q
setundef -zero -init
equiv_make -make_assert mv_weight_lane_gold_top mv_weight_lane_gate_top equiv
hierarchy -top equiv
prep -top equiv
EOF

echo "lane equivalence $build: induction"
yosys -q -l induction.log induction.ys >/dev/null
grep -A2 'Found .* \$equiv cells in equiv' induction.log | tail -n 3

echo "lane equivalence $build: base case"
sby -f -d base base.sby >base.log 2>&1 || true
status=$(cut -d' ' -f1 base/status 2>/dev/null || echo ERROR)
echo "base case: $status"
[ "$status" = PASS ]

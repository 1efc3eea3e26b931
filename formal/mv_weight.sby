[tasks]
prove
prove_small
prove_large

[options]
prove: mode prove
prove: depth 12
prove_small: mode prove
prove_small: depth 12
prove_large: mode prove
prove_large: depth 12

[engines]
prove: smtbmc bitwuzla
prove_small: smtbmc bitwuzla
prove_large: smtbmc bitwuzla

[script]
prove: read_slang --no-implicit-memories -D MV_BUILD_FORMAL -D FORMAL rtl/pkg/mv_pkg.sv rtl/common/mv_ram_1r1w.sv rtl/weight/mv_weight_log.sv rtl/weight/mv_weight_decay.sv rtl/weight/mv_weight_lane.sv rtl/weight/mv_weight_lag_checker.sv mv_weight_formal.sv --top mv_weight_formal
prove_small: read_slang --no-implicit-memories -D MV_BUILD_SMALL -D FORMAL rtl/pkg/mv_pkg.sv rtl/common/mv_ram_1r1w.sv rtl/weight/mv_weight_log.sv rtl/weight/mv_weight_decay.sv rtl/weight/mv_weight_lane.sv rtl/weight/mv_weight_lag_checker.sv mv_weight_formal.sv --top mv_weight_formal
prove_large: read_slang --no-implicit-memories -D MV_BUILD_LARGE -D FORMAL rtl/pkg/mv_pkg.sv rtl/common/mv_ram_1r1w.sv rtl/weight/mv_weight_log.sv rtl/weight/mv_weight_decay.sv rtl/weight/mv_weight_lane.sv rtl/weight/mv_weight_lag_checker.sv mv_weight_formal.sv --top mv_weight_formal
prep -top mv_weight_formal

[files]
rtl/
formal/mv_weight_formal.sv

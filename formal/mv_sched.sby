[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 96
cover: mode cover
cover: depth 96

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D MV_BUILD_FORMAL -D FORMAL -F rtl/sources.f rtl/sched/mv_sched_booking_checker.sv mv_sched_formal.sv --top mv_sched_formal
prep -top mv_sched_formal

[files]
rtl/
formal/mv_sched_formal.sv

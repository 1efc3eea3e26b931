[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 64

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D MV_BUILD_FORMAL -D FORMAL -F rtl/sources.f mv_voq_formal.sv --top mv_voq_formal
prep -top mv_voq_formal

[files]
rtl/
formal/mv_voq_formal.sv

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D MV_BUILD_FORMAL -D FORMAL -F rtl/sources.f rtl/admission/mv_refcount_checker.sv mv_refcount_formal.sv --top mv_refcount_formal
prep -top mv_refcount_formal

[files]
rtl/
formal/mv_refcount_formal.sv

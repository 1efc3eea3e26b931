[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 48
cover: mode cover
cover: depth 48

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D MV_BUILD_FORMAL -D FORMAL -F rtl/sources.f rtl/admission/mv_admission_checker.sv mv_admission_formal.sv --top mv_admission_formal
prep -top mv_admission_formal

[files]
rtl/
formal/mv_admission_formal.sv

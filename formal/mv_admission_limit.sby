[tasks]
prove

[options]
prove: mode prove
prove: depth 4

[engines]
prove: smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -D MV_BUILD_FORMAL -D FORMAL -F rtl/sources.f mv_admission_limit_formal.sv --top mv_admission_limit_formal
prep -top mv_admission_limit_formal

[files]
rtl/
formal/mv_admission_limit_formal.sv

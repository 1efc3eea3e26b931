[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 23
cover: mode cover
cover: depth 23

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D MV_BUILD_FORMAL -D FORMAL -F rtl/sources.f rtl/admission/mv_free_list_checker.sv mv_free_list_formal.sv --top mv_free_list_formal
prep -top mv_free_list_formal

[files]
rtl/
formal/mv_free_list_formal.sv

[tasks]
prove
pdr
bmc
deep
cover

[options]
prove: mode prove
prove: depth 3
pdr: mode prove
bmc: mode bmc
bmc: depth 20
deep: mode bmc
deep: depth 36
cover: mode cover
cover: depth 40

[engines]
# the harness holds no assumptions, so the check that they can be met is left out
prove: smtbmc bitwuzla
pdr: abc pdr
bmc: smtbmc --nopresat bitwuzla
deep: smtbmc --nopresat bitwuzla
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D MV_BUILD_FORMAL -D FORMAL -F rtl/sources.f mv_voq_formal.sv --top mv_voq_formal
prep -top mv_voq_formal

[files]
rtl/
formal/mv_voq_formal.sv

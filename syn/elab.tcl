set build $::env(MV_BUILD)

yosys read_slang -F rtl/$build.f --top mv_switch
yosys hierarchy -check -top mv_switch
yosys proc
yosys flatten
yosys opt_clean

# latches are never intended in this design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# undriven nets, multiple drivers and combinational loops
yosys check -assert
yosys stat

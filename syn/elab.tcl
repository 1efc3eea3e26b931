set build $::env(MV_BUILD)
set define MV_BUILD_[string toupper $build]

# the design without its bound checkers, which are for simulation
yosys read_slang -D $define -F rtl/sources.f --top mv_switch
yosys hierarchy -check -top mv_switch
yosys proc
yosys flatten
yosys opt_clean

# latches are never intended in this design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# undriven nets, multiple drivers and combinational loops
yosys check -assert
yosys stat

`verilator_config
// the tile has flat ports and no parameters, so it is verilated once and instanced per input
hier_block -module "mv_input_tile"

// the block wrapper makes every tile output depend on every tile input, which shows false loops
// through the scheduler; make lint checks the flat design for real ones
lint_off -rule UNOPTFLAT

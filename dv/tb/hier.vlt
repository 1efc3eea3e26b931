`verilator_config
// the tile has flat ports and no parameters, so it is verilated once and instanced per input
hier_block -module "mv_input_tile"

// the block wrapper makes every tile output depend on every tile input, which shows false loops
// through the scheduler; make lint checks the flat design for real ones
lint_off -rule UNOPTFLAT

// the harness counts the cells that reach each egress buffer from the crossbar stream and reads their headers
public_flat_rd -module "mv_cell_stream_if" -var "valid"
public_flat_rd -module "mv_cell_stream_if" -var "first"
public_flat_rd -module "mv_cell_stream_if" -var "last"
public_flat_rd -module "mv_cell_stream_if" -var "data"

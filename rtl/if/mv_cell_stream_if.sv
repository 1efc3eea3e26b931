interface mv_cell_stream_if;
  import mv_pkg::*;

  // one cell per output per slot at most, beats back to back, no backpressure
  port_mask_t valid;
  port_mask_t first;
  port_mask_t last;
  data_t data[NumPorts];

  // input-side mark of the copy, with its first beat
  port_mask_t mark;

  modport xbar(output valid, output first, output last, output data, output mark);
  modport egress(input valid, input first, input last, input data, input mark);
endinterface

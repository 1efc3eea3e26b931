interface mv_xbar_if;
  import mv_pkg::*;

  // beats read from each input's cell buffer
  port_mask_t in_valid;
  data_t in_data[NumPorts];

  // input-side marks by output, held with the cell's first beat
  port_mask_t in_mark[NumPorts];

  modport reader(output in_valid, output in_data, output in_mark);
  modport xbar(input in_valid, input in_data, input in_mark);
endinterface

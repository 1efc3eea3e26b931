interface mv_xbar_if;
  import mv_pkg::*;

  // beats read from each input's cell buffer
  port_mask_t in_valid;
  data_t in_data[NumPorts];

  modport reader(output in_valid, output in_data);
  modport xbar(input in_valid, input in_data);
endinterface
